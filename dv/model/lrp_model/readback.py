from . import regmap as rm
from .adapt import state_word
from .ingress import COUNT_MAX, classify

# FIRST READS
# Setup cycle of the earliest read that sees an event, as an offset from the event's port cycle
BOUNDARY_READ = 1
TRAILER_READ = 2
WRITE_READ = 1
LANE_READ = 3
MISSED_READ = 6
SLOT_READ = 2
HELD_READ = 1
RESPONSE_READ = 2
SATURATION_READ = (14, 30)
DRAINING_READ = 10
PROCESSING_READ = (12, 31)
NEVER = float("inf")

FREE, ACCUMULATING, DRAINING, PROCESSING = range(4)
COUNTER_MAX = 0xFFFFFFFF


LF_ADDRESSES = list(range(rm.LF_NUMBER, rm.LF_SAT_LOST + 4, 4)) + [rm.LF_SHIFT_SHOTS + 4 * n for n in range(4)] \
    + [rm.LF_SHIFTS + 4 * j for j in range(8)] + [rm.LF_ECC, rm.LF_UE_MASK_LO, rm.LF_UE_MASK_HI]
LD_ADDRESSES = [rm.LD_NUMBER, rm.LD_INFO, rm.LD_LENGTH] + [rm.LD_SHIFTS + 4 * j for j in range(8)] \
    + [rm.LD_UE_MASK_LO, rm.LD_UE_MASK_HI]
ECC_COUNT_MAX = 0xFFFF
ADAPT_STATE_ADDRESSES = {base + 4 * j: (which, j) for which, base in enumerate((rm.ADAPT_STATE_A, rm.ADAPT_STATE_B))
                         for j in range(8)}


def is_lf_hold(addr):
    """Registers that read the hold set, which an LF_NUMBER read loads."""
    return addr in LF_ADDRESSES and addr != rm.LF_NUMBER


def setup_of(cycle):
    """Setup cycle of a read that completed in `cycle`. Reads after reset never wait."""
    return cycle - 1


def set_at(events, clears, setup):
    """State of a W1C bit at a read's setup cycle: True, False or None where the order is free.
    events: (earliest, latest) first reads; clears: completion cycles of the clearing writes."""
    before = [cycle for cycle in clears if cycle < setup]
    since = before[-1] if before else -NEVER
    surely = any(since < earliest and latest <= setup for earliest, latest in events)
    maybe = any(latest > since and earliest <= setup for earliest, latest in events)
    return True if surely else (None if maybe else False)


def count_since(first_reads, clears, setup):
    """A counter cleared by COUNTER_CLEAR: events whose first read lies after the last clear."""
    before = [cycle for cycle in clears if cycle < setup]
    since = before[-1] if before else -NEVER
    return min(COUNTER_MAX, sum(1 for first in first_reads if since < first <= setup))


def held_count(holds, clears, setup):
    before = [cycle for cycle in clears if cycle < setup]
    since = before[-1] if before else -NEVER
    total = 0
    for first, last in holds:
        # held cycle h is first read in h + 1
        low = max(first + HELD_READ, since + 1)
        high = min(last + HELD_READ, setup)
        total += max(0, high - low + 1)
    return min(COUNTER_MAX, total)


def saturation_cycles(frame):
    """Lane cycle of each event that first takes a bin of the frame past 0xFFFF. The rows that a
    fault touched give their own, since a UE can change where a count starts."""
    walked = frame.ecc.lost if frame.ecc is not None else {}
    cycles = [cycle for cycle in frame.ecc.saturation_cycles.values()] if frame.ecc is not None else []
    counts = {key: COUNT_MAX + 2 for key in walked}
    for shot in frame.shots:
        if shot["missed"]:
            continue
        for cycle, channel, time in shot["events"]:
            outcome = classify(time, shot["start_time"], channel, frame.snapshot, shot.get("slot", 0))
            if outcome in ("gated", "oow"):
                continue
            key = (channel, outcome)
            counts[key] = counts.get(key, 0) + 1
            if counts[key] == COUNT_MAX + 1:
                cycles.append(cycle)
    return cycles


def irq_events(replay, obs, epoch):
    """First-read spans (earliest, latest) of the events of each interrupt status bit."""
    events = {bit: [] for bit in range(rm.IRQ_COUNT)}

    def add(bit, earliest, latest=None):
        latest = earliest if latest is None else latest
        if earliest < epoch.end:
            events[bit].append((earliest, latest))

    for frame in epoch.frames:
        if frame.done is not None:
            add(rm.IRQ_FRAME_DONE, frame.done + TRAILER_READ)
            if frame.dump_cut:
                add(rm.IRQ_DUMP_CUT, frame.done + TRAILER_READ)
        if frame.sat_lost:
            for cycle in saturation_cycles(frame):
                add(rm.IRQ_SATURATION, cycle + SATURATION_READ[0], cycle + SATURATION_READ[1])
        for slot in frame.slots:
            if slot not in frame.fired and slot < epoch.end:
                add(rm.IRQ_SAFETY_CAP, slot + SLOT_READ)
        for shot in frame.shots:
            if shot["missed"]:
                add(rm.IRQ_INGRESS_ERROR, shot["close"] + MISSED_READ)
        for read in ecc_reads(frame):
            add(rm.IRQ_ECC_CE if read.kind == "CE" else rm.IRQ_ECC_UE, *read.first_read)
    for first, _ in epoch.holds:
        add(rm.IRQ_FRAME_HELD, first + HELD_READ)
    for cycle, accepted, *_ in epoch.commits:
        add(rm.IRQ_COMMIT_DONE if accepted else rm.IRQ_COMMIT_REFUSED, cycle + WRITE_READ)
    for cycle in epoch.ingress.stray + epoch.ingress.unattributed:
        add(rm.IRQ_INGRESS_ERROR, cycle + LANE_READ)
    for (_, _, _, reason), (earliest, latest) in zip(epoch.dma_loads, epoch.load_results):
        if reason:
            add(rm.IRQ_DMA_REFUSED, earliest, latest)
    for response in error_responses(obs, epoch):
        add(rm.IRQ_DMA_ERROR, response["cycle"] + RESPONSE_READ)
    for bit in events:
        events[bit].sort()
    return events


def ecc_word(frame):
    if frame.ecc is None:
        return 0
    return min(frame.ecc.ce, ECC_COUNT_MAX) | min(frame.ecc.ue, ECC_COUNT_MAX) << 16


def ecc_reads(frame):
    return frame.ecc.reads if frame.ecc is not None else []


def count_range(spans, clears, setup):
    """(least, most) of a counter whose events have free first reads, cleared by COUNTER_CLEAR."""
    before = [cycle for cycle in clears if cycle < setup]
    since = before[-1] if before else -NEVER
    least = sum(1 for earliest, latest in spans if since < earliest and latest <= setup)
    most = sum(1 for earliest, latest in spans if latest > since and earliest <= setup)
    return min(COUNTER_MAX, least), min(COUNTER_MAX, most)


def error_responses(obs, epoch):
    """SLVERR and DECERR responses of the epoch with their burst addresses. One ID keeps responses
    in address order."""
    addresses = [fields for fields in obs.axi if fields and fields[0] == "AW"]
    responses = [fields for fields in obs.axi if fields and fields[0] == "B"]
    failing = []
    for aw, b in zip(addresses, responses):
        cycle = int(b[1])
        if int(b[2]) >= 2 and epoch.high <= cycle < epoch.end:
            failing.append({"cycle": cycle, "resp": int(b[2]), "address": int(aw[2], 16)})
    return failing


def irq_clears(epoch, bit):
    return [cycle for cycle, addr, data, err in epoch.writes if addr == rm.IRQ_STATUS and data >> bit & 1 and not err]


def irq_status_at(epoch, events, setup):
    """(value, unknown bits) of IRQ_STATUS for a read set up in `setup`."""
    value = unknown = 0
    for bit, spans in events.items():
        state = set_at(spans, irq_clears(epoch, bit), setup)
        if state is None:
            unknown |= 1 << bit
        elif state:
            value |= 1 << bit
    return value, unknown


class ReadModel:
    """Register values as reads see them, from the first reads of the interface specification."""

    def __init__(self, replay, epoch):
        self.replay = replay
        self.epoch = epoch
        self.events = irq_events(replay, replay.obs, epoch)
        self.errors = error_responses(replay.obs, epoch)
        self.hold = None

    # FRAMES
    def done_frames(self, setup):
        return [f for f in self.epoch.frames if f.done is not None and f.done + TRAILER_READ <= setup]

    def started(self, setup):
        return [f for f in self.epoch.frames if f.boundary + BOUNDARY_READ <= setup]

    def lf_set(self, frame):
        if frame is None:
            return {a: 0 for a in LF_ADDRESSES}
        counts = frame.counts
        shifts = frame.counts_by_shift
        words = {rm.LF_SHIFT_SHOTS + 4 * n: shifts[2 * n] | shifts[2 * n + 1] << 16 for n in range(4)}
        words |= {rm.LF_SHIFTS + 4 * j: state_word(frame.snapshot.shifts, j) for j in range(8)}
        return words | {
            rm.LF_NUMBER: frame.number & 0xFFFFFFFF,
            rm.LF_INFO: frame.cfg_id | frame.profile_b << 8 | frame.buffer << 9 | frame.dump << 10
            | len(frame.records) << 16,
            rm.LF_SHOTS: min(len(frame.fired), 0xFFFF) | min(frame.suppressed, 0xFFFF) << 16,
            rm.LF_ACCEPTED: counts.accepted,
            rm.LF_GATED: counts.gated,
            rm.LF_OUT_OF_WINDOW: counts.out_of_window,
            rm.LF_MISSED: counts.missed,
            rm.LF_DROPPED: 0,
            rm.LF_SAT_LOST: frame.sat_lost,
            rm.LF_ECC: ecc_word(frame),
            rm.LF_UE_MASK_LO: frame.ue_mask & 0xFFFFFFFF,
            rm.LF_UE_MASK_HI: frame.ue_mask >> 32,
        }

    def ld_set(self, setup):
        """Last-dump set of the latest dump frame complete by `setup`; no hold set."""
        dumps = [f for f in self.done_frames(setup) if f.dump_written]
        if not dumps:
            return {a: 0 for a in LD_ADDRESSES}
        frame = dumps[-1]
        words = {rm.LD_SHIFTS + 4 * j: state_word(frame.snapshot.shifts, j) for j in range(8)}
        return words | {
            rm.LD_NUMBER: frame.number & 0xFFFFFFFF,
            rm.LD_INFO: frame.cfg_id | frame.dump_format << 8 | frame.dump_cut << 9 | frame.dma_error << 10 | 1 << 11,
            rm.LD_LENGTH: frame.dump_length,
            rm.LD_UE_MASK_LO: frame.ue_mask & 0xFFFFFFFF,
            rm.LD_UE_MASK_HI: frame.ue_mask >> 32,
        }

    def buffer_states(self, setup):
        """Allowed STATUS codes of each buffer."""
        epoch = self.epoch
        if setup < epoch.release + rm.INIT_SWEEP_CYCLES:
            return [{PROCESSING}, {PROCESSING}]
        states = []
        for buffer in (0, 1):
            started = [f for f in self.started(setup) if f.buffer == buffer]
            if not started:
                states.append({FREE})
                continue
            frame = started[-1]
            if frame.done is not None and setup >= frame.done + TRAILER_READ:
                states.append({FREE})
                continue
            previous = epoch.frames[frame.number - 1] if frame.number > 0 else None
            latest = frame.close + PROCESSING_READ[1]
            if previous is not None:
                latest = max(latest, previous.done + 1 if previous.done is not None else NEVER)
            if setup < frame.close + DRAINING_READ:
                states.append({ACCUMULATING})
            elif setup < frame.close + PROCESSING_READ[0]:
                states.append({DRAINING})
            elif setup < latest:
                states.append({DRAINING, PROCESSING})
            else:
                states.append({PROCESSING})
        return states

    def status_at(self, setup):
        """(value, mask) of STATUS."""
        epoch = self.epoch
        value = int(any(c[1] and c[0] + WRITE_READ <= setup for c in epoch.commits))
        running = any(f.boundary + BOUNDARY_READ <= setup and (f.done is None or setup <= f.done + 1)
                      for f in epoch.frames)
        held = any(first <= setup <= last for first, last in epoch.holds)
        value |= running << 1 | held << 2 | (setup >= epoch.release + rm.INIT_SWEEP_CYCLES) << 3
        mask = 0xF
        for buffer, allowed in enumerate(self.buffer_states(setup)):
            shift = 4 + 2 * buffer
            if len(allowed) == 1:
                value |= next(iter(allowed)) << shift
                mask |= 3 << shift
            else:
                # DRAINING and PROCESSING differ only in the field's low bit
                value |= DRAINING << shift
                mask |= 2 << shift
        return value, mask

    # DMA
    def error_stream(self, address):
        streams = {dma_pass["stream"] for order in self.replay.dma_orders for dma_pass in order
                   if dma_pass["epoch"] == self.epoch.index
                   and any(a is not None and a & ~0xF == address for a in dma_pass["addresses"])}
        return streams.pop() if len(streams) == 1 else None

    def captures(self):
        """Error responses that load DMA_ERR_ADDR, ERROR_STREAM and ERROR_RESP: those a read set up
        in the next cycle would see with ERROR clear."""
        clears = [c for c, a, d, err in self.epoch.writes if a == rm.DMA_STATUS and d & 1 and not err]
        taken = []
        for response in self.errors:
            earlier = [(r["cycle"] + RESPONSE_READ,) * 2 for r in self.errors if r["cycle"] < response["cycle"]]
            state = set_at(earlier, clears, response["cycle"] + 1)
            if state is None:
                return None
            if not state:
                taken.append(response)
        return taken

    def dma_status_at(self, setup):
        """(value, mask) of DMA_STATUS, or None where a capture cannot be decided."""
        epoch = self.epoch
        clears = [c for c, a, d, err in epoch.writes if a == rm.DMA_STATUS and d & 1 and not err]
        value = 0
        mask = 0x37731
        error = set_at([(r["cycle"] + RESPONSE_READ,) * 2 for r in self.errors], clears, setup)
        cut_clears = [c for c, a, d, err in epoch.writes if a == rm.DMA_STATUS and d >> 17 & 1 and not err]
        cuts = [(f.done + TRAILER_READ,) * 2 for f in epoch.frames if f.dump_cut and f.done is not None]
        cut = set_at(cuts, cut_clears, setup)
        if cut is None:
            mask &= ~(1 << 17)
        else:
            value |= int(cut) << 17
        if error is None:
            mask &= ~1
        else:
            value |= int(error)
        taken = self.captures()
        if taken is not None:
            seen = [r for r in taken if r["cycle"] + RESPONSE_READ <= setup]
            pending = [r for r in taken if r["cycle"] + RESPONSE_READ - 1 == setup]
            if seen:
                stream = self.error_stream(seen[-1]["address"])
                value |= seen[-1]["resp"] << 2
                mask |= 0xC
                if stream is not None:
                    value |= stream << 1
                    mask |= 2
            if pending:
                mask &= ~0xE
        busy = False
        busy_unknown = False
        for stream in (0, 1):
            mine = [(load, result) for load, result in zip(epoch.dma_loads, epoch.load_results)
                    if load[1] == stream and load[0] < setup]
            if not mine:
                continue
            (_, _, _, reason), (earliest, latest) = mine[-1]
            loaded_bit = 0x10 << stream
            reason_shift = 8 + 4 * stream
            if setup < earliest:
                busy = True
            elif setup >= latest:
                value |= (loaded_bit if reason == 0 else 0) | reason << reason_shift
            else:
                busy_unknown = True
                mask &= ~(loaded_bit | 7 << reason_shift)
        if busy:
            value |= 1 << 16
        elif busy_unknown:
            mask &= ~(1 << 16)
        return value, mask

    def error_address_at(self, setup):
        """Allowed DMA_ERR_ADDR values."""
        taken = self.captures()
        if taken is None:
            return None
        seen = [r["address"] for r in taken if r["cycle"] + RESPONSE_READ <= setup]
        current = seen[-1] if seen else 0
        pending = [r["address"] for r in taken if r["cycle"] + RESPONSE_READ - 1 == setup]
        return {current} | set(pending)

    # ECC
    def all_ecc_reads(self, kind=None):
        return [r for f in self.epoch.frames for r in ecc_reads(f) if kind is None or r.kind == kind]

    def ecc_clears(self, bit):
        return [c for c, a, d, err in self.epoch.writes if a == rm.ECC_STATUS and d >> bit & 1 and not err]

    def fire_spans(self):
        return [(earliest + 1, f.done + TRAILER_READ if f.done is not None else NEVER)
                for f in self.epoch.frames if f.ecc is not None for earliest, _ in f.ecc.fires]

    def ecc_status_at(self, setup):
        """(value, mask) of ECC_STATUS."""
        value = 0
        mask = 0x7
        sources = {rm.ECC_STATUS_CE: [r.first_read for r in self.all_ecc_reads("CE")],
                   rm.ECC_STATUS_UE: [r.first_read for r in self.all_ecc_reads("UE")],
                   rm.ECC_STATUS_FIRED: self.fire_spans()}
        for bit, spans in sources.items():
            state = set_at(spans, self.ecc_clears(bit), setup)
            if state is None:
                mask &= ~(1 << bit)
            elif state:
                value |= 1 << bit
        return value, mask

    def ecc_count_at(self, kind, setup):
        return count_range([r.first_read for r in self.all_ecc_reads(kind)], self.epoch.counter_clears, setup)

    def capture_at(self, setup):
        """ECC_UE_CAPTURE, or None where the first UE since the last clear is not decided."""
        reads = self.all_ecc_reads("UE")
        state = set_at([r.first_read for r in reads], self.ecc_clears(rm.ECC_STATUS_UE), setup)
        if state is None:
            return None
        if not state:
            return 0
        clears = [c for c in self.ecc_clears(rm.ECC_STATUS_UE) if c < setup]
        since = clears[-1] if clears else -NEVER
        if any(r.first_read[0] <= since < r.first_read[1] for r in reads):
            return None
        after = sorted((r for r in reads if r.first_read[0] > since), key=lambda r: r.detect)
        if not after:
            return None
        first = after[0]
        if any(r.detect[0] <= first.detect[1] for r in after[1:]):
            return None
        return (first.buffer | first.bank << 1 | first.row << 5 | first.syndrome << 16 | 1 << 31)

    def inject_at(self, setup):
        """(value, mask) of ECC_INJECT: the fields of the last write and ARMED."""
        writes = [(c, d) for c, a, d, err in self.epoch.writes if a == rm.ECC_INJECT and not err and c < setup]
        if not writes:
            return 0, 0xFFFFFFFF
        cycle, data = writes[-1]
        value = data & rm.ECC_INJECT_FIELDS
        if not data >> 31 & 1:
            return value, 0xFFFFFFFF
        store = self.epoch.ecc_store
        injection = next((i for i in store.injections if i.armed == cycle), None)
        if injection is None or not injection.decided or injection.ambiguous:
            return value, 0x7FFFFFFF
        if injection.fire is None:
            return value | 1 << 31, 0xFFFFFFFF
        frame = self.epoch.frames[injection.fire[2]]
        earliest = injection.fire[0] + 1
        latest = frame.done + TRAILER_READ if frame.done is not None else NEVER
        if setup < earliest:
            return value | 1 << 31, 0xFFFFFFFF
        if setup >= latest:
            return value, 0xFFFFFFFF
        return value, 0x7FFFFFFF

    # VALUES
    def value_at(self, addr, cycle):
        """Value of a read that completed in `cycle`, or None for registers judged elsewhere."""
        epoch = self.epoch
        setup = setup_of(cycle)
        if addr == rm.FRAMES_STARTED:
            return len(self.started(setup))
        if addr == rm.FRAMES_DONE:
            return len(self.done_frames(setup))
        if addr == rm.ACTIVE_ID:
            started = self.started(setup)
            if not started:
                return 0
            frame = started[-1]
            return frame.cfg_id | frame.profile_b << 8 | frame.buffer << 9
        if addr == rm.COMMIT_STATUS:
            seen = [c for c in epoch.commits if c[0] + WRITE_READ <= setup]
            accepted = [c for c in seen if c[1]]
            if not seen:
                return 0
            last = seen[-1]
            committed_id = accepted[-1][4] if accepted else 0
            return last[2] | (not last[1]) << 4 | last[3] << 5 | committed_id << 8 | bool(accepted) << 16
        if addr == rm.UNATTRIBUTED:
            return count_since([t + LANE_READ for t in epoch.ingress.unattributed], epoch.counter_clears, setup)
        if addr == rm.STRAY_MARKERS:
            return count_since([t + LANE_READ for t in epoch.ingress.stray], epoch.counter_clears, setup)
        if addr == rm.HELD_CYCLES:
            return held_count(epoch.holds, epoch.counter_clears, setup)
        if rm.RUN_PROFILE <= addr < rm.RUN_PROFILE + 4 * len(rm.PROFILE_MASKS):
            started = self.started(setup)
            if not started:
                return 0
            return started[-1].profile.words()[addr - rm.RUN_PROFILE]
        if addr == rm.LF_NUMBER:
            done = self.done_frames(setup)
            return self.lf_set(done[-1] if done else None)[rm.LF_NUMBER]
        if addr in LD_ADDRESSES:
            return self.ld_set(setup)[addr]
        if addr in ADAPT_STATE_ADDRESSES:
            # seeding and apply take effect in the boundary cycle, first read B + 1
            which, index = ADAPT_STATE_ADDRESSES[addr]
            started = self.started(setup)
            table = started[-1].adapt_tables[which] if started else (0,) * 64
            return state_word(table, index)
        return None

    def check(self, log, cycle, addr, data, err):
        where = f"read {addr:03x} at {cycle}"
        setup = setup_of(cycle)
        if addr not in rm.ALL_REGS:
            log.expect(err == 1 and data == 0, f"{where}: no register there, expected pslverr and zero data")
            return
        if not log.expect(err == 0, f"{where}: unexpected pslverr"):
            return
        if addr == rm.ID:
            log.expect(data == rm.ID_VALUE, f"{where}: {data:08x}, expected {rm.ID_VALUE:08x}")
            return
        if addr == rm.LF_NUMBER:
            done = self.done_frames(setup)
            self.hold = done[-1] if done else None
        if is_lf_hold(addr):
            expected = self.lf_set(self.hold)[addr]
            names = "none" if self.hold is None else str(self.hold.number)
            log.expect(data == expected, f"{where}: {data:08x}, expected {expected:08x} from the hold set of "
                                         f"frame {names}")
            return
        if addr == rm.STATUS:
            expected, mask = self.status_at(setup)
            log.expect(data & mask == expected & mask, f"{where}: STATUS {data:08x}, expected {expected:08x} "
                                                       f"under mask {mask:x}")
            return
        if addr == rm.IRQ_STATUS:
            expected, unknown = irq_status_at(self.epoch, self.events, setup)
            mask = 0xFFFFFFFF & ~unknown
            log.expect(data & mask == expected & mask, f"{where}: IRQ_STATUS {data:08x}, expected {expected:08x} "
                                                       f"under mask {mask:x}")
            return
        if addr == rm.DMA_STATUS:
            expected, mask = self.dma_status_at(setup)
            log.expect(data & mask == expected & mask, f"{where}: DMA_STATUS {data:08x}, expected {expected:08x} "
                                                       f"under mask {mask:x}")
            return
        if addr == rm.ECC_STATUS:
            expected, mask = self.ecc_status_at(setup)
            log.expect(data & mask == expected & mask, f"{where}: ECC_STATUS {data:08x}, expected {expected:08x} "
                                                       f"under mask {mask:x}")
            return
        if addr in (rm.ECC_CE_COUNT, rm.ECC_UE_COUNT):
            least, most = self.ecc_count_at("CE" if addr == rm.ECC_CE_COUNT else "UE", setup)
            name = "ECC_CE_COUNT" if addr == rm.ECC_CE_COUNT else "ECC_UE_COUNT"
            log.expect(least <= data <= most, f"{where}: {name} {data}, expected "
                                              f"{least if least == most else f'{least} to {most}'}")
            return
        if addr == rm.ECC_UE_CAPTURE:
            expected = self.capture_at(setup)
            if expected is None:
                log.note(f"read {addr:03x} at {cycle} not judged: the first UE since the last clear is not "
                         f"decided by the port timing")
                return
            log.expect(data == expected, f"{where}: ECC_UE_CAPTURE {data:08x}, expected {expected:08x}")
            return
        if addr == rm.ECC_INJECT:
            expected, mask = self.inject_at(setup)
            log.expect(data & mask == expected & mask, f"{where}: ECC_INJECT {data:08x}, expected {expected:08x} "
                                                       f"under mask {mask:x}")
            return
        if addr == rm.DMA_ERR_ADDR:
            allowed = self.error_address_at(setup)
            if log.expect(allowed is not None, f"{where}: the first failing burst since the last clear is not "
                                               f"decided by the response cycles"):
                log.expect(data in allowed, f"{where}: DMA_ERR_ADDR {data:08x}, expected one of "
                                            f"{', '.join(f'{v:08x}' for v in sorted(allowed))}")
            return
        if addr in (rm.AGE_HIGHER_HIST, rm.AGE_HIGHER_POINTS):
            log.expect(data == 0, f"{where}: AGE_HIGHER {data}, expected 0")
            return
        expected = self.value_at(addr, cycle)
        if expected is not None:
            log.expect(data == expected, f"{where}: {data:08x}, expected {expected:08x}")
            return
        static = self.replay.shadow_at(self.epoch, cycle).read_static(addr)
        if static is not None:
            log.expect(data == static, f"{where}: {data:08x}, expected {static:08x}")
            return
        log.note(f"read {addr:03x} not judged")
