import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_zeros import (DUMP_CUT_IRQ, DUMP_CUT_STATUS, ID_PACKED, PACKED_MIN_BEATS, RAW_BEATS,  # noqa: E402
                          frame_hist, load_hist, packed_length, read_frame_shifts, read_last_dump, setup_packed,
                          strobe_plusargs)

SEED = "packed_cut_short_pattern"
SHORT_DIMS = [(0, 1, 1024), (0, 1024, 2)]  # 256 beats, room for a frame of zeros only
AMBIENT = 0.0006
SHOTS = 42  # a frame twice the readout, so a load after a trailer is active at the next pass start


def build(case):
    case.targets = ["drops", "latency"]
    profile = base_profile(dump_interval=1, shots=SHOTS)
    strobe_plusargs(case, 2048)

    # frame 0 is cut, frame 1 of zeros fits, and frames 2 on are raw through the same pattern
    targets = {channel: [(1500 + 50 * channel, 1.5)] for channel in range(64)}
    case.scene([0], profile, Scene(ambient=AMBIENT, targets=targets))
    case.scene([1], profile, Scene(ambient=0.0, targets={}))
    case.scene(range(2, 6), profile, Scene(ambient=AMBIENT, targets=targets))
    cut_length = packed_length(frame_hist(case, 0, profile))
    if cut_length <= 256:
        raise ValueError(f"{case.name}: frame 0 packs to {cut_length} beats, which the pattern holds")

    case.startup()
    case.read(rm.ID, ID_PACKED, 0xFFFFFFFF)
    case.program_kernel(0, [1, 2, 1], 1)
    setup_packed(case, SHORT_DIMS, [])
    case.write(rm.IRQ_ENABLE, DUMP_CUT_IRQ)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.read(rm.DMA_STATUS, 0, DUMP_CUT_STATUS)
    case.enable()

    # cut: status bit, interrupt and last-dump flag, and the length of the whole packed frame
    case.wait_frames(1)
    case.read(rm.DMA_STATUS, DUMP_CUT_STATUS, DUMP_CUT_STATUS | 1)
    case.read(rm.IRQ_STATUS, DUMP_CUT_IRQ, DUMP_CUT_IRQ)
    case.read_last_frame()
    read_frame_shifts(case, [0] * 64)
    read_last_dump(case, 0, 1, True, cut_length, cut=1, shifts=[0] * 64)
    case.write(rm.DMA_STATUS, DUMP_CUT_STATUS)
    case.read(rm.DMA_STATUS, 0, DUMP_CUT_STATUS)
    case.write(rm.IRQ_STATUS, DUMP_CUT_IRQ)
    case.read(rm.IRQ_STATUS, 0, DUMP_CUT_IRQ)

    # the frame of zeros fits, and the raw table takes over at the next pass start
    case.wait_frames(2)
    read_last_dump(case, 1, 1, True, PACKED_MIN_BEATS, shifts=[0] * 64)
    case.read(rm.DMA_STATUS, 0, DUMP_CUT_STATUS)
    case.read(rm.IRQ_STATUS, 0, DUMP_CUT_IRQ)
    load_hist(case, SHORT_DIMS, [], packed=False)

    # a raw frame through a short pattern is discarded silently, as in release 1.3
    case.wait_frames(3)
    case.read_last_frame()
    read_last_dump(case, 2, 1, False, RAW_BEATS, shifts=[0] * 64)
    case.read(rm.DMA_STATUS, 0, DUMP_CUT_STATUS)
    case.read(rm.IRQ_STATUS, 0, DUMP_CUT_IRQ)
    case.finish()
