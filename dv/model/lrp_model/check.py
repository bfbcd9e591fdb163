import bisect
import os
import sys
from dataclasses import replace

import numpy as np

from . import regmap as rm
from .adapt import gate_mask
from .casefiles import CaseError, Observations, load_case_json, parse_apb_preloads, parse_apb_writes, parse_shots
from .estimator import compare_channels, crosscheck_frame
from .histstore import read_faults
from .packed import TRUNCATED, PackedError, decode_frame, header_from_frame
from .records import decode_point, decode_trailer, describe
from .regmap import FORMAT_PACKED
from .process import NUM_CHANNELS, filtered_channels, is_windowed, out_of_window_span, process_frame
from .readback import ReadModel, error_responses, irq_events, irq_status_at
from .replay import Replay

LATENCY_LIMIT = 20000
RANGE_LIMIT = 1 / 64
AGREEMENT_LIMIT = 0.99
RANGE_PEAKS_MIN = 2000
FALSE_ECHO_TICKS = 32  # a point farther than this from every return of its channel is a false echo
ZOOM_HOLD_FRAMES = 10  # AUTO frames whose windows must hold every return


class Log:
    def __init__(self, name):
        self.name = name
        self.checks = 0
        self.failures = []
        self.notes = []

    def expect(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures.append(message)
        return condition

    def fail(self, message):
        self.expect(False, message)

    def note(self, message):
        self.notes.append(message)


# RECORDS
def check_records(replay, log, case):
    dma_errors_expected = "bresp_err_beat" in case.get("plusargs", {})
    last = len(replay.epochs) - 1
    for epoch in replay.epochs:
        observed = epoch.observed_frames
        if epoch.index == last:
            log.expect(len(observed) == len(epoch.frames),
                       f"epoch {epoch.index}: {len(epoch.frames)} frames started, {len(observed)} trailers")
        else:
            log.expect(len(observed) <= len(epoch.frames),
                       f"epoch {epoch.index}: more trailers ({len(observed)}) than frames ({len(epoch.frames)})")
        if epoch.tail_records and epoch.index != last:
            log.note(f"epoch {epoch.index}: {len(epoch.tail_records)} beats of a frame cut by reset")
        for frame, beats in zip(epoch.frames, observed):
            words = [word for _, word in beats]
            frame.observed = beats
            trailer = decode_trailer(words[-1])
            expected_trailer = frame.trailer
            if dma_errors_expected:
                frame.dma_error = bool(trailer["dma_error"])
                expected_trailer |= trailer["dma_error"] << 54
            expected = frame.records + [expected_trailer]
            where = f"epoch {epoch.index} frame {frame.number}"
            for position, (seen, want) in enumerate(zip(words, expected)):
                if seen != want:
                    log.fail(f"{where} beat {position}: seen {seen:016x} ({describe(seen)}), "
                             f"expected {want:016x} ({describe(want)})")
                    break
            else:
                log.expect(len(words) == len(expected),
                           f"{where}: {len(words) - 1} points, expected {len(expected) - 1}")
            log.checks += max(0, min(len(words), len(expected)) - 1)
            wrong = [w for w in words[:-1] if decode_point(w)["cfg_id"] != frame.cfg_id or w >> 63]
            log.expect(not wrong and trailer["cfg_id"] == frame.cfg_id,
                       f"{where}: configuration ID of a point or trailer differs from the frame's "
                       f"{frame.cfg_id:02x}")


# GATES AND SAFETY
def shot_gates(frame, shot):
    """Channels whose SPAD gate the model opens for one fired shot."""
    return gate_mask(frame.profile.channel_mask, frame.snapshot.shifts, shot["slot"])


def check_gates(replay, log):
    """spad_gate_o against the model, every bit of every cycle from release, named by frame and slot."""
    for epoch in replay.epochs:
        spans = []  # (on, off, mask, frame, slot)
        for frame in epoch.frames:
            for shot in frame.shots:
                on = shot["trigger"] + frame.profile.spad_on
                if on < epoch.end:
                    spans.append((on, shot["trigger"] + frame.profile.spad_off, shot_gates(frame, shot), frame.number,
                                  shot["slot"]))
        spans.sort()
        points = {epoch.release}
        for on, off, *_ in spans:
            points.update((on, off))
        points.update(cycle for cycle, _ in epoch.gates if cycle >= epoch.release)
        seen_changes = [(cycle, value) for cycle, value in epoch.gates]
        seen_cycles = [cycle for cycle, _ in seen_changes]
        on_cycles = [span[0] for span in spans]
        bad = 0
        for cycle in sorted(p for p in points if epoch.release <= p < epoch.end):
            position = bisect.bisect_right(seen_cycles, cycle) - 1
            seen = seen_changes[position][1] if position >= 0 else 0
            index = bisect.bisect_right(on_cycles, cycle) - 1
            expected, where = 0, "between shots"
            if index >= 0 and cycle < spans[index][1]:
                _, _, expected, number, slot = spans[index]
                where = f"frame {number} slot {slot}"
            log.checks += 64
            if seen != expected:
                if bad < 5:
                    wrong = [c for c in range(64) if (seen ^ expected) >> c & 1]
                    log.fail(f"epoch {epoch.index} cycle {cycle} ({where}): spad_gate_o {seen:016x}, expected "
                             f"{expected:016x}, channels {wrong[:8]}{' ...' if len(wrong) > 8 else ''}")
                bad += 1
        if bad:
            log.fail(f"epoch {epoch.index}: spad_gate_o differs in {bad} of the cycles where it can change")


def check_withheld(replay, log):
    """The TDC model's withheld events against the gates of the model: each one is of a channel whose
    gate stays closed for its shot, and each presented event of such a channel counts as gated."""
    for epoch in replay.epochs:
        for frame, ordinal, channel, time in epoch.unmatched_withheld[:5]:
            log.fail(f"epoch {epoch.index} frame {frame} shot {ordinal}: withheld event {channel} {time} is no "
                     f"event of a fired shot's S block")
        log.expect(not epoch.unmatched_withheld, f"epoch {epoch.index}: {len(epoch.unmatched_withheld)} withheld "
                                                 f"events match no S-block event")
        for frame in epoch.frames:
            presented_closed = 0
            for shot in frame.shots:
                gates = shot_gates(frame, shot)
                for channel, time in shot["withheld"]:
                    log.expect(not gates >> channel & 1,
                               f"epoch {epoch.index} frame {frame.number} shot {shot['ordinal']} (slot "
                               f"{shot['slot']}): event {channel} {time} withheld, but the gate of channel "
                               f"{channel} opens for this shot")
                presented_closed += sum(1 for channel, _ in shot["presented"] if not gates >> channel & 1)
            log.expect(presented_closed == 0, f"epoch {epoch.index} frame {frame.number}: {presented_closed} "
                                              f"S-block events presented while their channel's gate was closed")


def check_safety(replay, log):
    for epoch in replay.epochs:
        early = [t for t in epoch.triggers if t < epoch.release + rm.SAFETY_WINDOW]
        log.expect(not early, f"epoch {epoch.index}: triggers within one window of reset release: {early[:3]}")
        start = 0
        worst = 0
        for end, cycle in enumerate(epoch.triggers):
            while cycle - epoch.triggers[start] >= rm.SAFETY_WINDOW:
                start += 1
            count = end - start + 1
            cap = replay.cap_at(epoch, cycle)
            if count > cap:
                log.fail(f"epoch {epoch.index}: {count} triggers in the window ending {cycle}, cap {cap}")
                break
            worst = max(worst, count)
        log.expect(True, "")
        log.note(f"epoch {epoch.index}: at most {worst} triggers in any 1 ms window")


# REGISTER READ-BACK
def check_reads(replay, log):
    for epoch in replay.epochs:
        model = ReadModel(replay, epoch)
        for cycle, addr, data, err in epoch.reads:
            model.check(log, cycle, addr, data, err)


# DMA MEMORY IMAGE
def memory_faults(replay, obs, passes):
    """Expected bytes of one order of passes, and the addresses whose observed byte differs."""
    expected = {}
    loose = {}
    frames = {(f.epoch, f.number): f for e in replay.epochs for f in e.frames}
    for dma_pass in passes:
        frame = frames[(dma_pass["epoch"], dma_pass["frame"])]
        aborted = frame.dma_error and dma_pass["stream"] == 0
        esize = dma_pass["esize"]
        for address, value in zip(dma_pass["addresses"], dma_pass["values"]):
            if address is None:
                continue
            for byte in range(esize):
                target = (address + byte) & 0xFFFFFFFF
                new = (value >> (8 * byte)) & 0xFF
                if aborted:
                    options = loose.setdefault(target, {expected.get(target)})
                    options.add(new)
                else:
                    loose.pop(target, None)
                expected[target] = new
    bad = []
    for address, value in expected.items():
        seen = obs.memory.get(address)
        if not (seen in loose[address] if address in loose else seen == value):
            bad.append((address, seen, value))
    return expected, bad


def take_dma_errors(replay, case):
    """Each frame's DMA error flag from its observed trailer, where the case injects errors. The
    order of passes is chosen from the memory image, which leaves an aborted pass unwritten, so the
    flags must be known before it."""
    if "bresp_err_beat" not in case.get("plusargs", {}):
        return
    for epoch in replay.epochs:
        for frame, beats in zip(epoch.frames, epoch.observed_frames):
            frame.dma_error = bool(decode_trailer(beats[-1][1])["dma_error"])


def choose_dma_order(replay, obs):
    """The first order of passes that explains the memory image, else the one closest to it. The
    dump fields of every frame follow the order chosen."""
    best = None
    for passes in replay.dma_orders:
        expected, bad = memory_faults(replay, obs, passes)
        if best is None or len(bad) < len(best[2]):
            best = (passes, expected, bad)
        if not bad:
            break
    if best is not None:
        replay.apply_order(best[0])
        replay.memory_result = best[1:]
    return best


def check_memory(replay, obs, log, case):
    if not replay.dma_passes:
        log.expect(not obs.memory, f"memory written ({len(obs.memory)} bytes) with no DMA pass in the model")
        return
    expected, bad = replay.memory_result
    if len(replay.dma_orders) > 1:
        log.note(f"{len(replay.dma_orders)} orders of DMA loads and pass starts fit the port timing, "
                 f"judged by the memory image")
    for address, seen, value in bad[:5]:
        log.fail(f"memory {address:08x}: seen {seen if seen is None else f'{seen:02x}'}, expected {value:02x}")
    extra = [a for a in obs.memory if a not in expected]
    log.expect(not extra, f"memory written outside every DMA pattern, first at {extra[:1]}")
    log.checks += len(expected)
    if bad:
        log.fail(f"{len(bad)} memory bytes differ in all")


# PACKED DUMPS
def axi_bursts(obs, epoch):
    """Bursts written in the epoch, in address order, as lists of (line address, data, strobe)."""
    aws = [f for f in obs.axi if f[0] == "AW" and epoch.high <= int(f[1]) < epoch.end]
    ws = [f for f in obs.axi if f[0] == "W" and epoch.high <= int(f[1]) < epoch.end]
    bursts = []
    position = 0
    for aw in aws:
        address, count = int(aw[2], 16), int(aw[3]) + 1
        beats = ws[position:position + count]
        if len(beats) < count:
            break
        position += count
        bursts.append([(address + 16 * i, int(w[2], 16), int(w[3], 16)) for i, w in enumerate(beats)])
    return bursts


def pass_beats(dma_pass):
    """(line, strobe) of each beat of a pass in order. A beat is a run of elements at consecutive
    element addresses within one line."""
    esize = dma_pass["esize"]
    addresses = np.array([-1 if a is None else a for a in dma_pass["addresses"]], dtype=np.int64)
    addresses = addresses[addresses >= 0]
    if not len(addresses):
        return []
    lines = addresses & ~0xF
    starts = np.ones(len(addresses), dtype=bool)
    starts[1:] = (addresses[1:] != addresses[:-1] + esize) | (lines[1:] != lines[:-1])
    first = np.flatnonzero(starts)
    strobes = np.zeros(len(first), dtype=np.int64)
    beat = np.cumsum(starts) - 1
    np.bitwise_or.at(strobes, beat, ((1 << esize) - 1) << (addresses & 0xF))
    return list(zip(lines[first].tolist(), strobes.tolist()))


def written_dumps(replay, obs, epoch, passes, log):
    """Observed beats of each histogram pass, by the pass's position in `passes`. The histogram
    stream's bursts follow its passes in order; an aborted pass stops at its first missing beat."""
    frames = {(f.epoch, f.number): f for f in epoch.frames}
    expected = [pass_beats(p) for p in passes]
    hist_lines = {line for beats in expected for line, _ in beats}
    point_lines = {address & ~0xF for p in replay.dma_passes if p["epoch"] == epoch.index and p["stream"] == 1
                   for address in p["addresses"] if address is not None}
    flat = [(index, beat) for index, beats in enumerate(expected) for beat in beats]
    seen = []
    for burst in axi_bursts(obs, epoch):
        line = burst[0][0]
        upcoming = flat[len(seen)][1][0] if len(seen) < len(flat) else None
        if line in hist_lines and (line not in point_lines or line == upcoming):
            seen += burst
    written = [[] for _ in passes]
    position = 0
    for index, (dma_pass, beats) in enumerate(zip(passes, expected)):
        aborted = frames[(dma_pass["epoch"], dma_pass["frame"])].dma_error
        for number, (line, strobe) in enumerate(beats):
            if position < len(seen) and seen[position][0] == line:
                written[index].append(seen[position])
                position += 1
                continue
            if not aborted:
                observed = f"{seen[position][0]:08x}" if position < len(seen) else "nothing"
                log.fail(f"epoch {epoch.index} frame {dma_pass['frame']}: histogram beat {number} of "
                         f"{len(beats)} at line {line:08x}, the bus wrote {observed}")
            break
    return written


def compare_decoded(decoded, frame, where, log):
    header = header_from_frame(frame.snapshot, frame.counts_by_shift)
    log.expect(decoded.header == header, f"{where}: decoded header {decoded.header}, expected {header}")
    wrong = np.argwhere(decoded.bins != np.asarray(frame.hist))
    if len(wrong):
        channel, index = wrong[0]
        log.fail(f"{where}: {len(wrong)} decoded bins differ from the model, first channel {channel} bin "
                 f"{index}: {decoded.bins[channel, index]}, expected {frame.hist[channel][index]}")
    log.expect(decoded.length == frame.dump_length, f"{where}: walked {decoded.length} beats, the model "
                                                    f"{frame.dump_length}")
    log.checks += decoded.bins.size


def compare_partial(error, frame, where, log):
    done = error.channels
    if done and error.bins is not None:
        log.expect(np.array_equal(error.bins[:done], np.asarray(frame.hist)[:done]),
                   f"{where}: the {done} channels decoded before the frame ends differ from the model")


def check_packed(replay, obs, log):
    """Decodes every packed frame as the bus wrote it, and every packed frame that the final image
    still holds whole, back to the model's bins and header."""
    for epoch in replay.epochs:
        passes = [p for p in replay.dma_passes if p["epoch"] == epoch.index and p["stream"] == 0]
        if not any(p["format"] == FORMAT_PACKED for p in passes):
            continue
        if not log.expect(bool(obs.axi), f"epoch {epoch.index}: packed dumps but no axi.txt to decode"):
            continue
        frames = {f.number: f for f in epoch.frames}
        written = written_dumps(replay, obs, epoch, passes, log)
        for dma_pass, beats in zip(passes, written):
            if dma_pass["format"] != FORMAT_PACKED:
                continue
            frame = frames[dma_pass["frame"]]
            where = f"epoch {epoch.index} frame {frame.number} packed dump as written"
            image = b"".join(data.to_bytes(16, "little") for _, data, _ in beats)
            try:
                decoded = decode_frame(image)
            except PackedError as error:
                if frame.dump_cut or frame.dma_error:
                    log.expect(error.code == TRUNCATED or frame.dma_error, f"{where}: {error}")
                    compare_partial(error, frame, where, log)
                else:
                    log.fail(f"{where}: {error}")
                continue
            log.expect(not frame.dump_cut, f"{where}: decoded whole, but the model cuts it")
            compare_decoded(decoded, frame, where, log)
        check_final_dumps(passes, frames, obs, epoch, log)


def check_final_dumps(passes, frames, obs, epoch, log):
    """Packed frames whose bytes no later pass overwrote, decoded from the final memory image."""
    later = set()
    for dma_pass in reversed(passes):
        addresses = [a for a in dma_pass["addresses"] if a is not None]
        lines = {a & ~0xF for a in addresses}
        frame = frames[dma_pass["frame"]]
        whole = dma_pass["format"] == FORMAT_PACKED and not frame.dump_cut and not frame.dma_error
        # a pattern that meets itself overwrites its own beats, so the image holds no whole copy
        whole = whole and len(set(addresses)) == len(addresses)
        if whole and not lines & later:
            image = bytes(obs.memory.get(a + b, 0) for a in addresses for b in range(2))
            where = f"epoch {epoch.index} frame {frame.number} packed dump in the final image"
            try:
                compare_decoded(decode_frame(image), frame, where, log)
            except PackedError as error:
                log.fail(f"{where}: {error}")
        later |= lines


def check_dma_errors(replay, obs, log, case):
    injected = "bresp_err_beat" in case.get("plusargs", {})
    failing = [r for epoch in replay.epochs for r in error_responses(obs, epoch)]
    flagged = [f for e in replay.epochs for f in e.frames if f.observed and decode_trailer(f.observed[-1][1])["dma_error"]]
    if not injected:
        log.expect(not failing and not flagged, "DMA error response or trailer flag in a case without injection")
        return
    if log.expect(bool(failing), "no SLVERR or DECERR response seen although the case injects one"):
        log.expect(bool(flagged), "no trailer carries the DMA error flag")


def irq_line(replay, epoch, events, cycle):
    """Expected irq_o in `cycle`: True, False or None where an event's first read is free."""
    setup = cycle - 1
    enables = [d for c, a, d, err in epoch.writes if a == rm.IRQ_ENABLE and not err and c < setup]
    enable = enables[-1] & rm.IRQ_BITS if enables else 0
    value, unknown = irq_status_at(epoch, events, setup)
    if value & enable:
        return True
    return None if unknown & enable else False


def check_irq(replay, obs, log):
    """irq_o against IRQ_STATUS and IRQ_ENABLE as reads set up one cycle earlier would show them."""
    for epoch in replay.epochs:
        enabled = 0
        for c, a, d, err in epoch.writes:
            if a == rm.IRQ_ENABLE and not err:
                enabled |= d & rm.IRQ_BITS
        events = {bit: spans for bit, spans in irq_events(replay, obs, epoch).items() if enabled >> bit & 1}
        changes = [(c, level) for c, level in obs.irqs if epoch.high <= c < epoch.end]
        # both lines are steady between these cycles
        points = {epoch.release, *(c for c, _ in changes)}
        for spans in events.values():
            for earliest, latest in spans:
                points.update(range(earliest + 1, min(latest, earliest + 64) + 2))
                points.add(latest + 1)
        for c, a, d, err in epoch.writes:
            if a in (rm.IRQ_STATUS, rm.IRQ_ENABLE) and not err:
                points.update((c + 1, c + 2))
        bad = 0
        for cycle in sorted(p for p in points if epoch.release <= p < epoch.end):
            seen = [level for c, level in changes if c <= cycle]
            level = bool(seen[-1]) if seen else False
            want = irq_line(replay, epoch, events, cycle)
            if want is not None and level != want:
                if bad < 5:
                    log.fail(f"epoch {epoch.index}: irq_o {int(level)} in cycle {cycle}, expected {int(want)}")
                bad += 1
            log.checks += 1
        if bad:
            log.fail(f"epoch {epoch.index}: irq_o differs in {bad} cycles checked")


# TARGETS
def measure_targets(replay, obs, log, case):
    lines = []
    frames = [f for e in replay.epochs for f in e.frames if f.observed]
    wanted = case.get("targets", [])

    def target(name, value, limit, ok):
        lines.append(f"TARGET {name} {value} {limit} {'ok' if ok else 'MISS'}")
        log.expect(ok, f"target {name} missed: {value} against {limit}")

    if "drops" in wanted:
        flagged = sum(decode_trailer(f.observed[-1][1])["dropped"] for f in frames)
        counted = sum(data for e in replay.epochs for c, a, data, err in e.reads if a == rm.LF_DROPPED)
        target("dropped_events", counted + flagged, 0, counted + flagged == 0)
        accepted = sum(f.counts.accepted for f in frames)
        lines.append(f"INFO accepted_events {accepted}")
    if "range" in wanted:
        lines += measure_range(frames, log, case)
    if "latency" in wanted:
        worst = 0
        for frame in frames:
            if frame.fired:
                worst = max(worst, frame.observed[-1][0] - frame.fired[-1])
        target("last_shot_to_last_point_cycles", worst, LATENCY_LIMIT, bool(frames) and worst <= LATENCY_LIMIT)
    if "false_echoes" in wanted or "no_false_echoes" in wanted:
        echo_lines, windowed_false = count_false_echoes(frames, case)
        lines += echo_lines
        if "no_false_echoes" in wanted:
            target("windowed_false_echoes", windowed_false, 0, windowed_false == 0)
    if "no_hold" in wanted:
        held = sum(1 for e in replay.epochs for previous, frame in zip(e.frames, e.frames[1:])
                   if frame.boundary > previous.next_boundary)
        target("held_boundaries", held, 0, held == 0)
    if "one_order" in wanted:
        target("dma_orders", len(replay.dma_orders), 1, len(replay.dma_orders) == 1)
        loads = inside = 0
        for epoch in replay.epochs:
            windows = [(frame.close, frame.done if frame.done is not None else epoch.end)
                       for frame, stream, _ in epoch.dma_work if stream == 0]
            for (_, stream, _, reason), (earliest, latest) in zip(epoch.dma_loads, epoch.load_results):
                if stream == 0 and reason == 0:
                    loads += 1
                    inside += any(earliest <= end and latest >= start for start, end in windows)
        refused = sum(1 for e in replay.epochs for load in e.dma_loads if load[1] == 0 and load[3] != 0)
        dumps = [p for p in replay.dma_passes if p["stream"] == 0]
        packed = [p for p in dumps if p["format"] == FORMAT_PACKED]
        lines.append(f"INFO histogram_loads accepted {loads} refused {refused}, {inside} of the accepted "
                     f"with a result inside a dump frame's pass start window")
        lines.append(f"INFO dumps {len(dumps)} raw {len(dumps) - len(packed)} packed {len(packed)} cut "
                     f"{sum(1 for p in packed if p['cut'])}")
    if "ids" in wanted:
        wrong = 0
        for frame in frames:
            wrong += sum(1 for _, w in frame.observed if (w >> 52 & 0xFF if not w >> 63 else w >> 32 & 0xFF)
                         != frame.cfg_id)
        started = sum(len(e.frames) for e in replay.epochs)
        target("wrong_configuration_ids", wrong, 0, wrong == 0)
        target("frames_lost", started - len(frames), 0, started == len(frames))
        commits = sum(1 for e in replay.epochs for c in e.commits)
        lines.append(f"INFO commits {commits} accepted "
                     f"{sum(1 for e in replay.epochs for c in e.commits if c[1])} frames {started}")
    return lines


def count_false_echoes(frames, case):
    """Points away from every return per scene label and channel, with the count that the same
    histograms give with FINE_PILEUP clear, and the out-of-window level that the frames measured."""
    returns = {int(channel): row for channel, row in case.get("zoom_targets", {}).items()}
    labels = case.get("scene_labels", {})
    tallies = {}
    windowed_false = 0

    def false(channel, distance, offset):
        return all(abs((distance - offset) / 64 - delay) > FALSE_ECHO_TICKS for delay in returns.get(channel, []))

    for frame in frames:
        label = labels.get(str(frame.number), "all_frames")
        tally = tallies.setdefault(label, {"channel_frames": 0, "seen": [0] * NUM_CHANNELS, "release": 0,
                                           "level": []})
        offsets = frame.snapshot.offsets
        for _, word in frame.observed[:-1]:
            point = decode_point(word)
            if false(point["channel"], point["distance"], offsets[point["channel"]]):
                tally["seen"][point["channel"]] += 1
                windowed_false += point["windowed"]
        _, _, saturated = frame.counts.histogram()
        release = replace(frame.snapshot, profile=replace(frame.profile, fine_pileup=0))
        echoes = process_frame(frame.hist, release, frame.counts_by_shift, frame.counts.oow_channel, saturated,
                               frame.counts.pre_window)
        tally["release"] += sum(1 for e in echoes if false(e.channel, e.distance, offsets[e.channel]))
        for channel in range(NUM_CHANNELS):
            windows = frame.snapshot.windows[channel]
            if is_windowed(frame.snapshot, channel):
                tally["channel_frames"] += 1
                span = out_of_window_span(frame.profile, windows)
                if span:
                    tally["level"].append(frame.counts.oow_channel[channel] * (1 << frame.profile.zoom_shift) / span)
    lines = []
    for label, tally in sorted(tallies.items()):
        count = max(1, tally["channel_frames"])
        lines.append(f"INFO false_echoes {label} per_channel_frame {sum(tally['seen']) / count:.4f} "
                     f"total {sum(tally['seen'])} channel_frames {tally['channel_frames']} "
                     f"worst_channel {max(tally['seen'])} fine_pileup_clear {tally['release'] / count:.4f}")
        level = float(np.mean(tally["level"])) if tally["level"] else float("nan")
        lines.append(f"INFO out_of_window_level {label} counts_per_bin {level:.4f}")
    return lines, windowed_false


class RangeTally:
    def __init__(self):
        self.errors = []
        self.matched = self.fixed_only = self.float_only = 0

    def add(self, errors, matched, fixed_only, float_only):
        self.errors += errors
        self.matched += matched
        self.fixed_only += fixed_only
        self.float_only += float_only

    def figures(self):
        union = self.matched + self.fixed_only + self.float_only
        p999 = float(np.percentile(self.errors, 99.9)) if self.errors else float("nan")
        return p999, (self.matched / union if union else 0.0)


def channel_modes(frame, channel, labels):
    """Modes a channel of a frame counts toward: method, binning, scene label, and label by binning."""
    profile = frame.profile
    windowed = is_windowed(frame.snapshot, channel)
    method = "pileup" if profile.pileup_enable and not windowed else "plain"
    if windowed and profile.fine_pileup:
        method = "fine_pileup"
    binning = "zoom" if windowed else "coarse"
    modes = [method + ("_centroid" if profile.centroid else "_parabolic"), binning]
    if filtered_channels(frame.snapshot)[channel]:
        modes.append("spatial")
    label = labels.get(str(frame.number))
    if label:
        modes += [label, f"{label}_{binning}"]
    return modes


def measure_range(frames, log, case):
    lines = []
    total = RangeTally()
    by_mode = {}
    labels = case.get("scene_labels", {})
    xfilter = xagree = 0
    rules = {"plateau": 0, "edge": 0, "unexplained": 0}
    for frame in frames:
        fixed = []
        for _, word in frame.observed[:-1]:
            point = decode_point(word)
            echo = next((e for e in frame.echoes if e.channel == point["channel"] and e.rank == point["echo"]), None)
            if echo is not None:
                fixed.append((point["channel"], echo.bin, point["distance"]))
        results = compare_channels(frame.hist, frame.snapshot, frame.counts_by_shift, frame.counts.oow_channel,
                                   fixed, frame.counts.pre_window)
        for channel in range(NUM_CHANNELS):
            total.add(*results[channel])
            for mode in channel_modes(frame, channel, labels):
                by_mode.setdefault(mode, RangeTally()).add(*results[channel])
        fd, agree, frame_rules = crosscheck_frame(frame.hist, frame.snapshot, frame.counts_by_shift,
                                                  frame.counts.pre_window, frame.counts.oow_channel)
        xfilter += fd
        xagree += agree
        for key in rules:
            rules[key] += frame_rules[key]

    def target(name, value, limit, ok):
        lines.append(f"TARGET {name} {value} {limit} {'ok' if ok else 'MISS'}")
        log.expect(ok, f"target {name} missed: {value} against {limit}")

    def judge(prefix, tally):
        p999, agreement = tally.figures()
        target(f"{prefix}peaks_measured", tally.matched, RANGE_PEAKS_MIN, tally.matched >= RANGE_PEAKS_MIN)
        target(f"{prefix}range_error_p99.9_bins", f"{p999:.6f}", f"{RANGE_LIMIT:.6f}",
               bool(tally.errors) and p999 <= RANGE_LIMIT)
        target(f"{prefix}detection_agreement", f"{agreement:.5f}", AGREEMENT_LIMIT,
               tally.matched > 0 and agreement >= AGREEMENT_LIMIT)

    # a case that names its modes is judged per mode, otherwise over all peaks
    wanted = case.get("range_modes", [])
    if wanted:
        for mode in wanted:
            judge(f"{mode}_", by_mode.get(mode, RangeTally()))
    else:
        judge("", total)
    for mode, tally in sorted(by_mode.items()):
        if tally.errors:
            p999, agreement = tally.figures()
            within = sum(1 for v in tally.errors if v <= RANGE_LIMIT)
            lines.append(f"INFO range {mode} peaks {tally.matched} within_limit {within} p99.9 {p999:.6f} "
                         f"max {max(tally.errors):.6f} agreement {agreement:.5f} fixed_only {tally.fixed_only} "
                         f"float_only {tally.float_only}")
    lines.append(f"INFO detections matched {total.matched} fixed_only {total.fixed_only} "
                 f"float_only {total.float_only}")
    lines.append(f"XCHECK lfilter differing_bins {xfilter}")
    lines.append(f"XCHECK find_peaks agree {xagree} plateau {rules['plateau']} edge {rules['edge']} "
                 f"unexplained {rules['unexplained']}")
    log.expect(xfilter == 0, f"matched filter differs from lfilter in {xfilter} bins")
    log.expect(rules["unexplained"] == 0, f"{rules['unexplained']} peak differences against find_peaks "
                                          f"not explained by the plateau or edge rules")
    return lines


def check_coverage(replay, log, case):
    """Corners a case promises to reach, confirmed from the observations."""
    needs = case.get("cover", [])
    epochs = replay.epochs
    if "commit_at_boundary" in needs:
        offsets = set()
        syncs = [f.boundary for e in epochs for f in e.frames]
        for e in epochs:
            for cycle, *_ in e.commits:
                for b in syncs:
                    if abs(cycle - b) <= 1:
                        offsets.add(cycle - b)
        log.expect(offsets >= {-1, 0, 1}, f"commit completion offsets around a boundary reached {sorted(offsets)}, "
                                          f"need -1, 0 and +1")
    if "suppressed" in needs:
        log.expect(any(f.suppressed for e in epochs for f in e.frames), "no slot was suppressed")
    if "last_slot_refused" in needs:
        log.expect(any(f.slots and f.slots[-1] not in f.fired for e in epochs for f in e.frames),
                   "no frame had its last slot refused")
    if "zero_shot_frame" in needs:
        log.expect(any(f.slots and not f.fired for e in epochs for f in e.frames), "no frame with every slot refused")
    if "zoom_windows" in needs:
        log.expect(any(f.zoom and any(v for row in f.snapshot.windows for v, _ in row) for e in epochs for f in e.frames),
                   "no zoom frame had a valid window")
    if "zoom_fallback" in needs:
        fell_back = set()
        for e in epochs:
            windowed_before = set()
            for f in e.frames:
                if not f.zoom:
                    continue
                now = {c for c in range(64) if any(v for v, _ in f.snapshot.windows[c])}
                fell_back |= windowed_before - now
                windowed_before |= now
        log.expect(bool(fell_back), "no channel lost its windows and fell back to coarse binning")
    if "zoom_tracks_hold" in needs:
        check_zoom_hold(epochs, log, case)
    if "saturation" in needs:
        log.expect(any(f.sat_lost for e in epochs for f in e.frames), "no bin saturated")
    if "reset" in needs:
        log.expect(len(epochs) >= 2, "no reset seen")
    reads = [r for e in epochs for f in e.frames if f.ecc is not None for r in f.ecc.reads]
    if "ecc_ce" in needs:
        log.expect(any(r.kind == "CE" for r in reads), "no corrected row read")
    if "ecc_ue" in needs:
        log.expect(any(r.kind == "UE" for r in reads), "no uncorrectable row read")
    if "ecc_inject_fired" in needs:
        fired = [i for e in epochs if e.ecc_store is not None for i in e.ecc_store.injections if i.fire]
        log.expect(bool(fired), "no ECC_INJECT injection fired")
    if "ecc_ce_per_flip" in needs:
        # every single flip that the case planted is seen exactly once
        flips = sum(1 for f in replay.faults if f.kind == "flip" and f.b in (-1, f.a))
        corrected = sum(1 for r in reads if r.kind == "CE")
        log.expect(corrected == flips, f"{corrected} corrected row reads for {flips} single flips planted")


def check_zoom_hold(epochs, log, case):
    """Every AUTO frame from the third on has, on every channel with returns, a valid window over each
    return. Frame k reflects frames up to k - 2, so frames 0 and 1 run with no track."""
    delays = {int(channel): row for channel, row in case.get("zoom_targets", {}).items()}
    judged = 0
    for epoch in epochs:
        for frame in epoch.frames:
            if not frame.observed or not frame.zoom or frame.profile.manual or frame.number < 2:
                continue
            judged += 1
            span = 512 << frame.profile.zoom_shift
            for channel, row in delays.items():
                windows = frame.snapshot.windows[channel]
                for delay in row:
                    log.expect(any(valid and start <= delay < start + span for valid, start in windows),
                               f"frame {frame.number} channel {channel}: no window holds the return at "
                               f"{delay:.0f} ticks, windows {windows}")
    log.expect(bool(delays) and judged >= ZOOM_HOLD_FRAMES,
               f"{judged} AUTO frames judged for held windows, need {ZOOM_HOLD_FRAMES}")


def main(argv):
    if len(argv) != 2:
        print("usage: python3 -m lrp_model.check <case_dir>")
        return 2
    case_dir = argv[1].rstrip("/")
    name = os.path.basename(case_dir)
    log = Log(name)
    try:
        case = load_case_json(case_dir)
        name = case.get("name", name)
        shots = parse_shots(os.path.join(case_dir, "shots.txt"))
        obs = Observations(case_dir)
        apb_writes = parse_apb_writes(os.path.join(case_dir, "apb.txt"))
        apb_preloads = parse_apb_preloads(os.path.join(case_dir, "apb.txt"))
        faults = read_faults(os.path.join(case_dir, "faults.txt"))
        replay = Replay(obs, shots, case, log, apb_writes, apb_preloads, faults).run()
        take_dma_errors(replay, case)
        choose_dma_order(replay, obs)
        check_records(replay, log, case)
        check_gates(replay, log)
        check_safety(replay, log)
        check_reads(replay, log)
        check_withheld(replay, log)
        check_memory(replay, obs, log, case)
        check_packed(replay, obs, log)
        check_dma_errors(replay, obs, log, case)
        check_irq(replay, obs, log)
        check_coverage(replay, log, case)
        lines = measure_targets(replay, obs, log, case)
    except (CaseError, ValueError, KeyError, IndexError) as error:
        print(f"FAIL {name}: cannot check: {type(error).__name__}: {error}")
        return 1
    for line in lines:
        print(line)
    for note in sorted(set(log.notes)):
        print(f"NOTE {note}")
    if log.failures:
        for failure in log.failures[:40]:
            print(f"FAIL {name}: {failure}")
        if len(log.failures) > 40:
            print(f"FAIL {name}: {len(log.failures) - 40} more failures")
        return 1
    print(f"PASS {name} {log.checks} checks")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
