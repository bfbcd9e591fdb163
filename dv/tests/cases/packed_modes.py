import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import ChannelScene, auto, fill  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.casefiles import Observations, load_case_json, parse_apb_writes, parse_shots  # noqa: E402
from lrp_model.check import Log  # noqa: E402
from lrp_model.replay import Replay  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402
from lrp_model.gen import base_profile  # noqa: E402
from packed_zeros import (HIST_BASE, ID_PACKED, LD_NUMBER, LD_SHIFTS, LF_SHIFTS,  # noqa: E402
                          PACKED_MAX_BEATS, RAW_BEATS, ROTATION_DIMS, SLOT, decode_packed, load_hist,
                          read_frame_shifts, read_last_dump, slot_bytes)
from range_scenes import ZOOM_KERNEL, tick_rate, zoom_layout, zoom_profile  # noqa: E402

SEED = "packed_modes_zoom_auto_disabled"
SHIFT_MAX = 2
AUTO_SHOTS = 64  # a frame well beyond the readout, so a load after a trailer is active at the next pass
SEEDS = [channel % 3 for channel in range(64)]  # frames 0 and 1 run these shifts
PACKED_SLOTS = 5  # frames 1 to 5, each in its own slot after the raw frame's
PACKED_DIMS = [(0, 1, 1024), (SLOT, 1024, 66)]
PACKED_MODS = [(1, 0, 0, SLOT, PACKED_SLOTS)]
DISABLED = [*range(8, 16), *range(40, 48)]


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"hist_full_strobes": 1, "hist_addr_lo": f"{HIST_BASE + 2 * SLOT:08x}",
                          "hist_addr_hi": f"{HIST_BASE + 2 * SLOT * (PACKED_SLOTS + 1):08x}"})
    adaptive = auto(base_profile(shots=AUTO_SHOTS, period_cyc=420, dump_interval=1), SHIFT_MAX)
    mask = (1 << 64) - 1
    for channel in DISABLED:
        mask &= ~(1 << channel)
    zoom = zoom_profile(dump_interval=1, channel_mask=mask)
    windows, zoom_targets = zoom_layout(case.rng)

    ambient = {channel: 0.0003 for channel in range(64)}
    targets = {channel: [(1000 + 60 * channel, 1.5)] for channel in range(64)}
    fill(case, range(3), adaptive, ChannelScene(ambient, targets))
    enabled = [channel for channel in range(64) if channel not in DISABLED]
    scene = Scene(ambient=tick_rate(0.1, 1 << zoom.zoom_shift, zoom.shots),
                  targets={channel: zoom_targets[channel] for channel in enabled}, channels=enabled)
    case.scene(range(3, 8), zoom, scene)

    case.startup()
    case.read(rm.ID, ID_PACKED, 0xFFFFFFFF)
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_kernel(1, ZOOM_KERNEL, len(ZOOM_KERNEL) // 2)
    case.program_shots(SEEDS)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, 0x20000000)
    load_hist(case, ROTATION_DIMS, [], packed=False)
    case.write(rm.DMA_CTRL, 3)
    case.program_profile(adaptive)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # AUTO with mixed shifts: frame 0 raw, frame 1 packed, both on the seeded shifts
    case.wait_frames(1)
    case.read_last_frame()
    case.read_shift_shots()
    read_frame_shifts(case, SEEDS)
    read_last_dump(case, 0, 1, False, RAW_BEATS, shifts=SEEDS)
    load_hist(case, PACKED_DIMS, PACKED_MODS, packed=True)
    case.wait_frames(2)
    case.read_last_frame()
    case.read_shift_shots()
    read_frame_shifts(case, SEEDS)
    read_last_dump(case, 1, 1, True, shifts=SEEDS)
    case.enable(False)

    # frame 2 runs the first AUTO results, so its shifts are the model's to judge
    case.wait_frames(3)
    case.read_last_frame()
    case.read_shift_shots()
    read_frame_shifts(case)
    read_last_dump(case, 2, 1, True)

    # zoom frames with disabled channels, whose blocks are dumped all the same
    case.program_windows(windows)
    case.write(rm.MODE, 1)
    case.program_profile(zoom)
    case.commit(reason=0, cfg_id=2)
    case.enable()
    case.wait_id(2)
    case.wait_frames(4)
    case.read_last_frame()
    read_frame_shifts(case, [0] * 64)
    read_last_dump(case, 3, 2, True, shifts=[0] * 64)
    case.finish()


# SCALING JUDGE
# Run as a script on the case folder after the checker. The packed frames are decoded by a walk of
# their own, not the model's decoder.
JUDGED = {0: False, 1: True, 2: True}  # frame: packed


def scaled(bins, counts, shifts):
    if any(counts[s] == 0 for s in shifts):
        return None
    factors = np.array([counts[0] / counts[s] for s in shifts])
    return np.asarray(bins, dtype=np.float64) * factors[:, None]


def register_sets(reads):
    """Per frame number: LF_SHIFT_SHOTS counts and LF_SHIFTS from the LF hold set, LD_SHIFTS from
    the last-dump set, each from the reads that follow the frame's LF_NUMBER or LD_NUMBER read."""
    sets = {}
    lf = ld = None
    for _, addr, data, err in reads:
        if err:
            continue
        if addr == rm.LF_NUMBER:
            lf = sets.setdefault(data, {})
        elif addr == LD_NUMBER:
            ld = sets.setdefault(data, {})
        elif lf is not None and rm.LF_SHIFT_SHOTS <= addr < rm.LF_SHIFT_SHOTS + 16:
            n = (addr - rm.LF_SHIFT_SHOTS) // 4
            lf.setdefault("counts", [None] * 8)[2 * n:2 * n + 2] = [data & 0xFFFF, data >> 16]
        elif lf is not None and LF_SHIFTS <= addr < LF_SHIFTS + 32:
            j = (addr - LF_SHIFTS) // 4
            lf.setdefault("lf_shifts", [None] * 64)[8 * j:8 * j + 8] = [data >> 4 * k & 7 for k in range(8)]
        elif ld is not None and LD_SHIFTS <= addr < LD_SHIFTS + 32:
            j = (addr - LD_SHIFTS) // 4
            ld.setdefault("ld_shifts", [None] * 64)[8 * j:8 * j + 8] = [data >> 4 * k & 7 for k in range(8)]
    return sets


def judge(case_dir):
    """Each judged frame scaled with count[0] / count[s_c] from its header and from the registers
    read after it must equal the model's bins scaled with the model's counts and shifts."""
    case = load_case_json(case_dir)
    obs = Observations(case_dir)
    replay = Replay(obs, parse_shots(os.path.join(case_dir, "shots.txt")), case, Log(case["name"]),
                    parse_apb_writes(os.path.join(case_dir, "apb.txt"))).run()
    frames = {f.number: f for f in replay.epochs[0].frames}
    sets = register_sets(obs.reads)
    failures = []
    for number, packed in JUDGED.items():
        where = f"frame {number}"
        frame, registers = frames.get(number), sets.get(number, {})
        if frame is None or not all(key in registers for key in ("counts", "lf_shifts", "ld_shifts")):
            failures.append(f"{where}: no model frame or no register reads to scale it")
            continue
        model_shifts = list(frame.snapshot.shifts)
        if len(set(model_shifts)) < 2:
            failures.append(f"{where}: shifts {sorted(set(model_shifts))} are not mixed")
        want = scaled(frame.hist, frame.counts_by_shift, model_shifts)
        if want is None:
            failures.append(f"{where}: a channel's shift has no fired count in the model")
            continue
        ways = {"LF_SHIFTS": registers["lf_shifts"], "LD_SHIFTS": registers["ld_shifts"]}
        if packed:
            decoded, reason = decode_packed(slot_bytes(obs.memory, number, PACKED_MAX_BEATS))
            if decoded is None:
                failures.append(f"{where}: packed dump does not decode: {reason}")
                continue
            counts, header_shifts, bins, _ = decoded
            sources = [("header", counts, header_shifts)]
        else:
            raw = np.frombuffer(slot_bytes(obs.memory, number, RAW_BEATS), dtype="<u2")
            bins = raw.reshape(64, 1024)
            sources = []
        sources += [(name, registers["counts"], shifts) for name, shifts in ways.items()]
        for name, counts, shifts in sources:
            got = scaled(bins, counts, shifts)
            if got is None:
                failures.append(f"{where}: a shift of {name} has no fired count")
            elif not np.array_equal(got, want):
                bad = np.argwhere(got != want)[0]
                failures.append(f"{where}: scaled from {name}, channel {bad[0]} bin {bad[1]} is "
                                f"{got[tuple(bad)]}, the model's {want[tuple(bad)]}")
    return case["name"], failures


def main(argv):
    if len(argv) != 2:
        print("usage: packed_modes.py <case_dir>")
        return 2
    name, failures = judge(argv[1])
    for failure in failures:
        print(f"FAIL {name}: {failure}")
    if failures:
        return 1
    print(f"PASS {name} scaled {len(JUDGED)} dumps from their header and registers")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
