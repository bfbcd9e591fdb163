import bisect
import copy
import itertools
from dataclasses import dataclass, field

import numpy as np

from . import regmap as rm
from .adapt import AdaptState, frame_shifts, shift_counts, stage
from .dma import ELEMENT_SIZE, StreamTable, check_load, default_staging, hist_elements, point_elements
from .ingress import FrameCounts, Ingress, accumulate
from .markers import own_marker_cycle
from .packed import BEAT_ELEMENTS, RAW_BEATS, header_from_frame, image_elements, pack_frame
from .histstore import EccStore, apply_to_counts, match_applied, spread_flags
from .process import NUM_CHANNELS, Snapshot, channel_weights, filtered_channels, is_windowed, process_frame
from .readback import TRAILER_READ
from .records import point_record, trailer_record
from .sequencer import LFSR_SEED, Limiter, frame_slots
from .zoom import Tracks

RELEASE_DELAY = 2  # first cycle after release is cycle_high + 2
INIT_SWEEP = rm.INIT_SWEEP_CYCLES
CAP_TOLERANCE = 2  # slots this close to a SAFETY_CAP write or to the release window are not judged
FIRST_BOUNDARY_LIMIT = 16
BUFFER_FREE_DELAY = 2  # trailer to the boundary that the freed buffer allows
LOAD_RESULT_DELAY = 7
LOAD_WAIT_EXTRA = 8  # after the trailer of the pass a waiting load follows
DMA_ORDERS_LIMIT = 256


@dataclass
class Frame:
    epoch: int
    number: int
    boundary: int
    bank: object
    cfg_id: int
    profile: object
    profile_b: bool
    zoom: bool
    dump: bool
    dma_hist: bool
    dma_points: bool
    buffer: int
    slots: list = field(default_factory=list)
    fired: list = field(default_factory=list)
    next_boundary: int = 0
    close: int = 0
    shots: list = field(default_factory=list)
    done: object = None
    snapshot: object = None
    counts: object = None
    hist: object = None
    sat_lost: int = 0
    echoes: list = field(default_factory=list)
    records: list = field(default_factory=list)
    trailer: int = 0
    observed: list = None
    dma_error: bool = False
    counts_by_shift: tuple = (0,) * 8  # count[s] of the close
    adapt_tables: tuple = None  # AUTO state of profiles A and B after the boundary
    staged: object = None
    trailer_base: int = 0  # trailer without the flags of the DMA order
    dump_written: bool = False
    dump_format: int = 0
    dump_cut: bool = False
    dump_length: int = 0
    raw_values: list = None
    packed_image: bytes = None
    ecc: object = None  # FrameEcc of the frame's row reads
    ue_mask: int = 0  # channels flagged by their own UEs
    held: int = 0  # channels without echoes, the UE flags after the spatial filter
    saturated: object = None

    def dump_values(self, dump_format):
        """Elements of the frame's dump in the given format."""
        if dump_format == rm.FORMAT_PACKED:
            if self.packed_image is None:
                header = header_from_frame(self.snapshot, self.counts_by_shift)
                self.packed_image = pack_frame(self.hist, header)
            return image_elements(self.packed_image)
        if self.raw_values is None:
            self.raw_values = hist_elements(self.hist)
        return self.raw_values

    @property
    def fired_slots(self):
        fired = set(self.fired)
        return [n for n, slot in enumerate(self.slots) if slot in fired]

    @property
    def suppressed(self):
        return len(self.slots) - len(self.fired)


@dataclass
class Epoch:
    index: int
    low: int
    high: int
    end: float
    release: int = 0
    writes: list = field(default_factory=list)
    syncs: list = field(default_factory=list)
    triggers: list = field(default_factory=list)
    records: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    gates: list = field(default_factory=list)
    frames: list = field(default_factory=list)
    commits: list = field(default_factory=list)  # (cycle, accepted, reason, profile, id)
    cap_changes: list = field(default_factory=list)  # (cycle, cap)
    enable_changes: list = field(default_factory=list)  # (cycle, enable)
    write_log: list = field(default_factory=list)  # (cycle, addr, data, applied) for reads
    shadows: dict = field(default_factory=dict)  # shadow after write_log[n], made when first read
    counter_clears: list = field(default_factory=list)
    dma_loads: list = field(default_factory=list)  # (cycle, stream, staging, reason)
    dma_bases: list = field(default_factory=list)  # (cycle, stream, base)
    dma_load_writes: list = field(default_factory=list)  # (cycle, pslverr)
    load_results: list = field(default_factory=list)  # (earliest, latest) per entry of dma_loads
    holds: list = field(default_factory=list)  # (first, last) held cycle
    dma_work: list = field(default_factory=list)  # (frame, stream, values) in frame order
    ingress: object = None
    withheld: list = field(default_factory=list)  # (frame, ordinal, channel, time) the TDC model held back
    unmatched_withheld: list = field(default_factory=list)
    observed_frames: list = field(default_factory=list)
    tail_records: list = field(default_factory=list)
    ecc_store: object = None


def split_epochs(obs):
    epochs = []
    resets = obs.resets
    for index, (low, high) in enumerate(resets):
        end = resets[index + 1][0] if index + 1 < len(resets) else float("inf")
        epoch = Epoch(index=index, low=low, high=high, end=end, release=high + RELEASE_DELAY)

        def inside(cycle, epoch=epoch):
            return epoch.high <= cycle < epoch.end

        epoch.writes = [w for w in obs.writes if inside(w[0])]
        epoch.syncs = [c for c in obs.syncs if inside(c)]
        epoch.triggers = [c for c in obs.triggers if inside(c)]
        epoch.records = [r for r in obs.records if inside(r[0])]
        epoch.reads = [r for r in obs.reads if inside(r[0])]
        epoch.gates = [g for g in obs.gates if inside(g[0])]
        epochs.append(epoch)
    return epochs


def group_records(records):
    frames = []
    current = []
    for cycle, word, last in records:
        current.append((cycle, word))
        if last:
            frames.append(current)
            current = []
    return frames, current


class Replay:
    """Rebuilds what the block must have done from the firmware writes and the observed boundaries,
    triggers and inputs."""

    def __init__(self, obs, shots_book, case, log, apb_writes=None, apb_preloads=None, faults=()):
        self.obs = obs
        self.faults = list(faults)
        self.apb_writes = apb_writes
        self.apb_preloads = apb_preloads or []
        self.shots_book = shots_book
        self.case = case
        self.log = log
        self.marker_delay = case.get("marker_delay", 2)
        self.epochs = split_epochs(obs)
        self.memory = {}
        self.memory_loose = {}
        self.dma_passes = []
        self.dma_orders = []

    def run(self):
        for epoch in self.epochs:
            epoch.observed_frames, epoch.tail_records = group_records(epoch.records)
        match_applied(self.faults, self.obs.faults_applied, self.epochs, self.log)
        for epoch in self.epochs:
            self.configure(epoch)
            self.sequence(epoch)
            self.attribute(epoch)
            self.process(epoch)
        self.plan_dma()
        return self

    # CONFIGURATION TIMELINE
    def configure(self, epoch):
        shadow = rm.Shadow()
        committed = None
        last_id = 0
        interleave_b = False
        dump_counts = [0, 0]
        trailer_cycles = [frame[-1][0] for frame in epoch.observed_frames]
        events = [(c, 0, "sync", i) for i, c in enumerate(epoch.syncs)]
        strobes = [0xF] * len(epoch.writes)
        if self.apb_writes is not None:
            script = self.apb_writes[epoch.index] if epoch.index < len(self.apb_writes) else []
            script = script[:len(epoch.writes)]
            self.log.expect([(a, d) for a, d, _ in script] == [(w[1], w[2]) for w in epoch.writes[:len(script)]],
                            f"epoch {epoch.index}: writes.txt does not follow the W and WE ops of apb.txt")
            strobes[:len(script)] = [strobe for _, _, strobe in script]
        events += [(w[0], 1, "write", w + (strobe,)) for w, strobe in zip(epoch.writes, strobes)]
        events.sort(key=lambda e: (e[0], e[1]))
        epoch.write_log.append((epoch.high, None, None, False))
        epoch.shadows[0] = copy.deepcopy(shadow)
        dma_ctrl = 0
        for cycle, _, kind, item in events:
            if kind == "sync":
                number = item
                if committed is None:
                    self.log.fail(f"epoch {epoch.index}: frame_sync at {cycle} with no accepted commit")
                    bank = rm.Bank()
                else:
                    bank = committed
                if bank.mode == 2:
                    use_b = interleave_b
                    interleave_b = not interleave_b
                else:
                    use_b = False
                profile = bank.profile_b if use_b else bank.profile_a
                zoom = rm.profile_runs_zoom(bank, profile, use_b)
                interval = profile.dump_interval
                dump = interval != 0 and dump_counts[use_b] % interval == 0
                dump_counts[use_b] += 1
                done = trailer_cycles[number] if number < len(trailer_cycles) else None
                frame = Frame(epoch=epoch.index, number=number, boundary=cycle, bank=bank, cfg_id=bank.cfg_id,
                              profile=profile, profile_b=use_b, zoom=zoom, dump=dump,
                              dma_hist=bool(dma_ctrl & 1), dma_points=bool(dma_ctrl & 2), buffer=number % 2,
                              done=done)
                epoch.frames.append(frame)
                continue
            _, addr, data, err, strobe = item
            expected_err = shadow.access_error(addr, data, strobe)
            if addr == rm.DMA_LOAD and expected_err is False:
                epoch.dma_load_writes.append((cycle, err))
                expected_err = None  # judged against the load results in plan_dma
            if expected_err is not None:
                self.log.expect(bool(err) == expected_err,
                                f"write {addr:03x}={data:08x} at {cycle}: pslverr {err}, expected {int(expected_err)}")
            if err:
                epoch.write_log.append((cycle, addr, data, False))
                continue
            shadow.write(addr, data)
            if addr == rm.COMMIT and data & 1:
                bank = shadow.bank()
                reason, failing = rm.validate(bank)
                if reason == rm.REASON_NONE:
                    # a snapshot keeps its ID until reset, so the latest frame of each buffer counts
                    live = set()
                    for buffer in (0, 1):
                        started = [f for f in epoch.frames if f.buffer == buffer and f.boundary < cycle]
                        if started:
                            live.add(started[-1].cfg_id)
                    new_id = rm.next_config_id(last_id, committed.cfg_id if committed else 0, live)
                    last_id = new_id
                    bank.cfg_id = new_id
                    committed = bank
                    interleave_b = False
                    dump_counts = [0, 0]
                    epoch.commits.append((cycle, True, 0, 0, new_id))
                else:
                    epoch.commits.append((cycle, False, reason, failing, committed.cfg_id if committed else 0))
            elif addr == rm.SAFETY_CAP:
                epoch.cap_changes.append((cycle, shadow.safety_cap))
            elif addr == rm.CTRL:
                epoch.enable_changes.append((cycle, data & 1))
            elif addr == rm.DMA_CTRL:
                dma_ctrl = data & 3
            elif addr in (rm.DMA_HIST_BASE, rm.DMA_POINTS_BASE):
                epoch.dma_bases.append((cycle, int(addr == rm.DMA_POINTS_BASE), data & 0xFFFFFFF0))
            elif addr == rm.COUNTER_CLEAR and data & 1:
                epoch.counter_clears.append(cycle)
            elif addr == rm.DMA_LOAD:
                stream = data & 1
                staging = copy.deepcopy(shadow.staging[stream])
                epoch.dma_loads.append((cycle, stream, staging, check_load(stream, staging)))
            epoch.write_log.append((cycle, addr, data, True))

    def cap_at(self, epoch, cycle):
        cap = 1024
        for when, value in epoch.cap_changes:
            if when < cycle:
                cap = value
        return cap

    def enable_at(self, epoch, cycle):
        enable = 0
        for when, value in epoch.enable_changes:
            if when < cycle:
                enable = value
        return enable

    # SEQUENCER
    def sequence(self, epoch):
        state = LFSR_SEED
        limiter = Limiter(epoch.release)
        trigger_set = set(epoch.triggers)
        on_slot = set()
        for index, frame in enumerate(epoch.frames):
            frame.slots, frame.next_boundary, state = frame_slots(frame.boundary, frame.profile, state)
            if frame.slots:
                frame.close = frame.slots[-1] + frame.profile.spad_off + frame.profile.tdc_bound
            for slot in frame.slots:
                if slot >= epoch.end:
                    break
                limiter.cap = self.cap_at(epoch, slot)
                permitted = limiter.permits(slot)
                fired = slot in trigger_set
                near_cap_write = any(abs(slot - when) <= CAP_TOLERANCE for when, _ in epoch.cap_changes)
                near_release = abs(slot - limiter.blocked_until) <= CAP_TOLERANCE
                if not (near_cap_write or near_release):
                    self.log.expect(fired == permitted,
                                    f"epoch {epoch.index} frame {frame.number} slot {slot}: "
                                    f"{'fired' if fired else 'suppressed'}, limiter model "
                                    f"{'permits' if permitted else 'refuses'} (cap {limiter.cap}, "
                                    f"{len(limiter.fired)} in window)")
                if fired:
                    limiter.fire(slot)
                    frame.fired.append(slot)
                    on_slot.add(slot)
            following = epoch.frames[index + 1].boundary if index + 1 < len(epoch.frames) else None
            self.check_boundary(epoch, index, frame, following)
        stray = [t for t in epoch.triggers if t not in on_slot]
        self.log.expect(not stray, f"epoch {epoch.index}: triggers off any slot at {stray[:5]}")
        if epoch.frames:
            self.check_first_boundary(epoch)

    def check_boundary(self, epoch, index, frame, following):
        """Next boundary after `frame`, and the hold before it. A hold runs from the due boundary up to
        the cycle before the buffer's return (its last trailer plus 2), or up to a write that clears
        ENABLE."""
        due = frame.next_boundary
        if not self.enable_at(epoch, due):
            return
        previous = epoch.frames[index - 1] if index > 0 else None
        if previous is None:
            free = due
        else:
            free = previous.done + BUFFER_FREE_DELAY if previous.done is not None else float("inf")
        expected = max(due, free)
        disables = [when for when, value in epoch.enable_changes if not value and due <= when < expected]
        if disables:
            epoch.holds.append((due, disables[0]))
            return
        if expected > due:
            epoch.holds.append((due, min(expected, epoch.end) - 1))
        if following is None:
            return
        self.log.expect(following == expected,
                        f"epoch {epoch.index} frame {frame.number + 1}: boundary at {following}, expected "
                        f"{expected} (due {due}, buffer free {free})")

    def check_first_boundary(self, epoch):
        first = epoch.frames[0].boundary
        accepted = [c for c, ok, *_ in epoch.commits if ok]
        enables = [c for c, value in epoch.enable_changes if value]
        if not accepted or not enables:
            return
        ready = max(min(accepted), epoch.release + INIT_SWEEP)
        enable_before = [c for c in enables if c < first]
        if enable_before:
            ready = max(ready, enable_before[-1])
        self.log.expect(ready < first <= ready + FIRST_BOUNDARY_LIMIT + 2,
                        f"epoch {epoch.index}: first boundary at {first}, conditions held from {ready}")

    # ATTRIBUTION
    def attribute(self, epoch):
        book = self.shots_book.get(epoch.index, {"shots": {}, "global": []})
        withheld = {}
        for line in self.obs.withheld:
            if line[0] == epoch.index:
                withheld.setdefault((line[1], line[2]), []).append((line[3], line[4]))
        shots = []
        inputs = []
        blocks = []  # (events, marker cycle, first order) of each S block presented whole
        order = 0
        for frame in epoch.frames:
            frame.shots = []
            close_offset = frame.profile.spad_off + frame.profile.tdc_bound
            fired_slots = frame.fired_slots
            for ordinal, trigger in enumerate(frame.fired):
                shot = {"trigger": trigger, "close": trigger + close_offset, "frame": frame.number,
                        "ordinal": ordinal, "slot": fired_slots[ordinal], "withheld": [], "presented": []}
                frame.shots.append(shot)
                shots.append(shot)
                entry = book["shots"].get((frame.number, ordinal))
                marker_cycle = trigger + 1 + self.marker_delay
                start = entry["start_time"] if entry else 0
                own_marker = own_marker_cycle(entry, trigger, self.marker_delay)
                if own_marker is not None:
                    inputs.append((own_marker, order, "M", start, 0))
                order += 1
                held = withheld.pop((frame.number, ordinal), [])
                if entry:
                    events = entry["events"]
                    if not held:
                        shot["presented"] = list(events)
                        blocks.append((events, marker_cycle, order))
                        order += len(events)
                    else:
                        # a withheld event leaves its lane empty, so the others keep their cycles
                        for j, (channel, time) in enumerate(events):
                            if (channel, time) in held:
                                held.remove((channel, time))
                                shot["withheld"].append((channel, time))
                                epoch.withheld.append((frame.number, ordinal, channel, time))
                                continue
                            shot["presented"].append((channel, time))
                            inputs.append((marker_cycle + j // 4, order, "E", channel, time))
                            order += 1
                    for kind, offset, a, b in entry["raw"]:
                        inputs.append((trigger + offset, order if kind == "E" else -1, kind, a, b))
                        order += 1
                epoch.unmatched_withheld += [(frame.number, ordinal, channel, time) for channel, time in held]
        for cycle, channel, time in book["global"]:
            inputs.append((epoch.high + cycle, order, "E", channel, time))
            order += 1
        epoch.unmatched_withheld += [(frame, ordinal, channel, time) for (frame, ordinal), rows in withheld.items()
                                     for channel, time in rows]
        # S-block event j of a block is on a lane in cycle marker + j // 4
        sizes = [len(events) for events, _, _ in blocks]
        total = sum(sizes)
        values = itertools.chain.from_iterable(itertools.chain.from_iterable(events for events, _, _ in blocks))
        pairs = np.fromiter(values, dtype=np.int64, count=2 * total).reshape(-1, 2)
        lane = np.arange(total) - np.repeat(np.cumsum([0] + sizes)[:-1], sizes)
        cycle = np.repeat(np.array([first for _, first, _ in blocks], dtype=np.int64), sizes) + lane // 4
        order = np.repeat(np.array([first for _, _, first in blocks], dtype=np.int64), sizes) + lane

        # X lines and G lines, and S-block events around a withheld one
        others = np.array([item[:2] + item[3:] for item in inputs if item[2] != "M"], dtype=np.int64).reshape(-1, 4)
        cycle = np.concatenate((cycle, others[:, 0]))
        order = np.concatenate((order, others[:, 1]))
        channel = np.concatenate((pairs[:, 0], others[:, 2]))
        time = np.concatenate((pairs[:, 1], others[:, 3]))

        # the internal reset ignores the lanes until its release, two cycles after rst_ni rises
        live = (epoch.release <= cycle) & (cycle < epoch.end)
        markers = [item for item in inputs if item[2] == "M" and epoch.release <= item[0] < epoch.end]
        epoch.ingress = Ingress()
        epoch.ingress.run_columns(shots, markers, cycle[live], order[live], channel[live], time[live])

    # PROCESSING
    def process(self, epoch):
        """Frames in order. A frame is finished one frame late, because a fault can read the other
        buffer, and its tracks and AUTO results are still applied two frames on."""
        tracks = Tracks()
        adapt = AdaptState()
        store = EccStore(epoch, self.faults, self.log)
        epoch.ecc_store = store
        for frame in epoch.frames:
            # the frame that last used this buffer is applied at the boundary, two frames on
            earlier = epoch.frames[frame.number - 2] if frame.number >= 2 else None
            if earlier is not None:
                tracks.apply(earlier.snapshot, earlier.echoes,
                             [is_windowed(earlier.snapshot, c) for c in range(NUM_CHANNELS)], earlier.held)
            adapt.boundary(frame.bank, earlier.staged if earlier is not None else None)
            frame.adapt_tables = adapt.snapshot()
            shifts = frame_shifts(frame.bank, frame.profile, frame.adapt_tables[int(frame.profile_b)])
            bank = frame.bank
            if frame.zoom:
                windows = bank.windows if frame.profile.manual else tracks.auto_windows(frame.profile)
            else:
                windows = tuple(((0, 0), (0, 0)) for _ in range(NUM_CHANNELS))
            taps, _, centre = bank.kernel(frame.profile.kernel)
            frame.snapshot = Snapshot(cfg_id=frame.cfg_id, profile=frame.profile, zoom=frame.zoom,
                                      profile_b=frame.profile_b, frame_number=frame.number, dump=frame.dump,
                                      taps=taps, centre=centre, offsets=bank.offsets, windows=windows,
                                      dma_hist=frame.dma_hist, dma_points=frame.dma_points,
                                      cols=rm.cols_of(bank.cols), shifts=shifts)
            frame.counts_by_shift = shift_counts(frame.fired_slots)
            frame.counts = accumulate(frame.shots, frame.snapshot, FrameCounts())
            if frame.number >= 1:
                self.finish(epoch, epoch.frames[frame.number - 1])
        if epoch.frames:
            self.finish(epoch, epoch.frames[-1])

    def finish(self, epoch, frame):
        hist, frame.sat_lost, saturated = frame.counts.histogram()
        hist = self.preloaded(epoch, frame, hist)
        frame.ecc = epoch.ecc_store.finish(frame)
        if frame.ecc.delivered or frame.ecc.lost:
            hist, frame.sat_lost, saturated = apply_to_counts(frame.ecc, hist, frame.counts.raw)
        frame.hist = hist
        frame.saturated = saturated
        frame.ue_mask = frame.ecc.mask
        frame.held = spread_flags(frame.ue_mask, frame.snapshot, filtered_channels(frame.snapshot),
                                  channel_weights)
        echoes = process_frame(frame.hist, frame.snapshot, frame.counts_by_shift, frame.counts.oow_channel,
                               saturated, frame.counts.pre_window)
        # a flagged channel reports no echoes, stages nothing and keeps its tracks
        frame.echoes = [echo for echo in echoes if not frame.held >> echo.channel & 1]
        frame.staged = stage(frame.cfg_id, frame.profile, frame.profile_b, frame.snapshot.shifts,
                             frame.counts_by_shift, frame.echoes, saturated, frame.held)
        frame.records = [point_record(echo, frame.cfg_id) for echo in frame.echoes]
        frame.trailer = trailer_record(frame.number, frame.cfg_id, len(frame.records), dropped=False,
                                       saturated=frame.sat_lost > 0, ingress_error=frame.counts.missed > 0,
                                       profile_b=frame.profile_b, dump=frame.dump, dma_error=False,
                                       ecc_ue=frame.ecc.ue > 0)
        frame.trailer_base = frame.trailer
        frame.dump_written = frame.dump and frame.dma_hist
        self.collect_dma(epoch, frame)
        if not epoch.ecc_store.needs_events():
            # the per-event arrays are kept only for an epoch whose rows the store walks
            frame.counts.binned = None

    def preloads_of(self, epoch):
        """(cycle, channel, counts) of the testbench's preloads in the epoch: the PRELOAD ops of the
        script in order, at the cycles of obs/preload.txt."""
        ops = self.apb_preloads[epoch.index] if epoch.index < len(self.apb_preloads) else []
        cycles = [(cycle, channel) for cycle, channel in self.obs.preloads if epoch.high <= cycle < epoch.end]
        if not ops and not cycles:
            return []
        if not self.log.expect([channel for channel, _ in ops] == [channel for _, channel in cycles],
                               f"epoch {epoch.index}: preload.txt does not follow the PRELOAD ops of apb.txt"):
            return []
        return [(cycle, channel, counts) for (cycle, channel), (_, counts) in zip(cycles, ops)]

    def preloaded(self, epoch, frame, hist):
        """Counts of a frame with the preloads it starts from. A preload fills both buffers, so the
        first frame on each buffer after it adds its events to the preloaded counts."""
        preloads = self.preloads_of(epoch)
        if not preloads:
            return hist
        hist = np.array(hist, dtype=np.int64)
        for cycle, channel, counts in preloads:
            first = next((f for f in epoch.frames if f.buffer == frame.buffer and f.boundary > cycle), None)
            if first is frame:
                hist[channel] = np.minimum(hist[channel] + np.array(counts, dtype=np.int64), 0xFFFF)
        return hist

    # DMA PASSES
    def collect_dma(self, epoch, frame):
        if frame.dma_points:
            slots = {echo.channel * 4 + echo.rank: word for echo, word in zip(frame.echoes, frame.records)}
            epoch.dma_work.append((frame, 1, point_elements(slots)))
        if frame.dma_hist and frame.dump:
            # the format comes from the table active at the pass start
            epoch.dma_work.append((frame, 0, None))

    def time_loads(self, epoch):
        """Result cycles of the loads, and the pslverr of every DMA_LOAD write against them. A result
        lands 7 cycles after its write, or later when the load follows an accepted load of its stream
        that may not be active yet and so waits for the running pass."""
        windows = {stream: [(frame.close, frame.done if frame.done is not None else epoch.end)
                            for frame, which, _ in epoch.dma_work if which == stream] for stream in (0, 1)}
        epoch.load_results = []
        for index, (cycle, stream, _, _) in enumerate(epoch.dma_loads):
            earliest = latest = cycle + LOAD_RESULT_DELAY
            pending = [result for (_, which, _, reason), result in zip(epoch.dma_loads[:index], epoch.load_results)
                       if which == stream and reason == 0]
            if pending:
                active = any(start >= pending[-1][1] and end < cycle for start, end in windows[stream])
                running = [end for start, end in windows[stream] if end >= cycle]
                if not active and running:
                    latest = max(latest, running[0] + LOAD_WAIT_EXTRA)
            epoch.load_results.append((earliest, latest))
        for cycle, err in epoch.dma_load_writes:
            # a write set up while a load moves gets pslverr
            setup = cycle - 1
            moving = [(load[0], result) for load, result in zip(epoch.dma_loads, epoch.load_results)
                      if load[0] < cycle]
            if not moving:
                expected = False
            else:
                earliest, latest = moving[-1][1]
                if setup < earliest:
                    expected = True
                elif setup >= latest:
                    expected = False
                else:
                    continue
            self.log.expect(bool(err) == expected, f"DMA_LOAD write at {cycle}: pslverr {err}, expected "
                                                   f"{int(expected)}")

    def plan_dma(self):
        """Every order of table loads and base writes against pass starts that the port timing allows.

        A pass starts after its frame closes and before its trailer, but the exact cycle is not seen at
        the ports, so a load or base write inside that span gives one order per side."""
        groups = []
        for epoch in self.epochs:
            self.time_loads(epoch)
            for stream in (0, 1):
                work = [item for item in epoch.dma_work if item[1] == stream]
                if not work:
                    continue
                windows = [(frame.close, frame.done if frame.done is not None else epoch.end)
                           for frame, _, _ in work]
                tables = [(earliest, latest, staging) for (_, which, staging, reason), (earliest, latest)
                          in zip(epoch.dma_loads, epoch.load_results) if which == stream and reason == 0]
                bases = [(cycle + 1, cycle + 1, base) for cycle, which, base in epoch.dma_bases if which == stream]
                allowed = None
                if stream == 0:
                    allowed = self.format_rule(epoch, work, tables)
                table_choices = in_place_choices(tables, windows, allowed)
                if not table_choices:
                    self.log.fail(f"epoch {epoch.index}: no order of histogram loads and pass starts gives the "
                                  f"formats that the LD_INFO reads show")
                    table_choices = in_place_choices(tables, windows)
                options = []
                for table_counts in table_choices:
                    for base_counts in in_place_choices(bases, windows):
                        options.append(self.run_stream(epoch, stream, work, tables, table_counts, bases,
                                                       base_counts))
                groups.append(options)
        total = 1
        for options in groups:
            total *= len(options)
        if total > DMA_ORDERS_LIMIT:
            self.log.fail(f"{total} orders of DMA loads and pass starts are possible, more than the checker "
                          f"tries ({DMA_ORDERS_LIMIT})")
            groups = [options[:1] for options in groups]
        self.dma_orders = [[item for passes in choice for item in passes] for choice in itertools.product(*groups)]
        self.dma_passes = self.dma_orders[0] if self.dma_orders else []
        self.apply_order(self.dma_passes)

    def format_rule(self, epoch, work, tables):
        """Whether a dump frame may run the table that `count` accepted loads leave, by the FORMAT
        that LD_INFO reads showed while the frame was the last dump. Firmware tells which of two
        tables of different formats a frame used in the same way, and the pass start itself is not
        seen at the ports."""
        dones = [frame.done for frame, _, _ in work]
        reads = [(cycle - 1, data) for cycle, addr, data, err in epoch.reads if addr == rm.LD_INFO and not err]
        seen = []
        for index, done in enumerate(dones):
            formats = set()
            if done is not None:
                following = dones[index + 1] if index + 1 < len(dones) else None
                last = following + TRAILER_READ if following is not None else epoch.end
                formats = {data >> 8 & 1 for setup, data in reads if done + TRAILER_READ <= setup < last}
            seen.append(formats.pop() if len(formats) == 1 else None)
        formats = [rm.FORMAT_RAW] + [staging.get("format", rm.FORMAT_RAW) for _, _, staging in tables]

        def allowed(index, count):
            return seen[index] is None or formats[count] == seen[index]
        return allowed

    def apply_order(self, passes):
        """Dump fields of frame completion and the trailer's cut flag under one order of passes."""
        self.dma_passes = passes
        frames = {(f.epoch, f.number): f for e in self.epochs for f in e.frames}
        for frame in frames.values():
            frame.dump_format, frame.dump_cut, frame.dump_length = rm.FORMAT_RAW, False, 0
        for dma_pass in passes:
            if dma_pass["stream"] == 0:
                frame = frames[(dma_pass["epoch"], dma_pass["frame"])]
                frame.dump_format = dma_pass["format"]
                frame.dump_cut = dma_pass["cut"]
                frame.dump_length = dma_pass["length"]
        for frame in frames.values():
            frame.trailer = frame.trailer_base | int(frame.dump_cut) << 55

    def run_stream(self, epoch, stream, work, tables, table_counts, bases, base_counts):
        esize = ELEMENT_SIZE[stream]
        table = StreamTable(default_staging(stream))
        loaded = 0
        passes = []
        for (frame, _, values), table_count, base_count in zip(work, table_counts, base_counts):
            # a newer load replaces one that has not become active
            if table_count > loaded:
                table = StreamTable(tables[table_count - 1][2])
                loaded = table_count
            base = bases[base_count - 1][2] if base_count else 0
            dump_format = table.format if stream == 0 else rm.FORMAT_RAW
            if stream == 0:
                values = frame.dump_values(dump_format)
            addresses = table.run_pass(base, esize, len(values))
            # a packed frame that its pattern cannot hold is cut and flagged, a raw one is not
            cut = dump_format == rm.FORMAT_PACKED and addresses[-1] is None
            length = len(values) // BEAT_ELEMENTS if dump_format == rm.FORMAT_PACKED else RAW_BEATS
            passes.append({"epoch": epoch.index, "frame": frame.number, "stream": stream,
                           "addresses": addresses, "values": values, "esize": esize, "format": dump_format,
                           "cut": cut, "length": length})
        return passes

    # READ-BACK HELPERS
    def shadow_at(self, epoch, cycle):
        """Shadow after the last write before `cycle`. It is rebuilt from the nearest shadow made
        before it, since a copy after every write costs more than the reads need."""
        keys = [entry[0] for entry in epoch.write_log]
        position = max(bisect.bisect_left(keys, cycle) - 1, 0)
        if position not in epoch.shadows:
            made = sorted(epoch.shadows)
            start = made[bisect.bisect_right(made, position) - 1]
            shadow = copy.deepcopy(epoch.shadows[start])
            for _, addr, data, applied in epoch.write_log[start + 1:position + 1]:
                if applied:
                    shadow.write(addr, data)
            epoch.shadows[position] = shadow
        return epoch.shadows[position]


def in_place_choices(changes, windows, allowed=None):
    """For each pass, how many of the time-ordered changes are in place at its start, over every
    assignment the spans allow. A change (first, last, item) is in place for a start at or after
    `last`, and for none before `first`. A pass starts within its window (earliest, latest).
    `allowed(index, count)`, where given, drops the counts that pass `index` cannot have run."""
    choices = []

    def walk(index, floor, chosen):
        if index == len(windows):
            choices.append(tuple(chosen))
            return
        earliest, latest = windows[index]
        least = sum(1 for change in changes if change[1] <= earliest)
        most = sum(1 for change in changes if change[0] <= latest)
        for count in range(max(least, floor), most + 1):
            if allowed is None or allowed(index, count):
                walk(index + 1, count, chosen + [count])

    walk(0, 0, [])
    return choices
