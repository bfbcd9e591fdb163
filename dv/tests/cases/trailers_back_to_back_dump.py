import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import trailers_back_to_back as plain  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_zeros import (PACKED_MIN_BEATS, read_frame_shifts, read_last_dump, setup_packed,  # noqa: E402
                          strobe_plusargs)

SEED = "trailers_back_to_back_packed_dumps"


FLAT_CHANNELS = range(8)
FLAT_START = 5


def flat_frame(case, frame, profile):
    """One count in every bin of FLAT_CHANNELS over the frame. A flat histogram equals its own ambient
    level, so no bin passes the threshold."""
    bins = 1024
    ticks = 1 << profile.bin_shift
    for ordinal in range(profile.shots):
        delays = [ticks * b + ticks // 2 for b in range(ordinal, bins, profile.shots)]
        events = sorted(((channel, FLAT_START + delay) for delay in delays for channel in FLAT_CHANNELS),
                        key=lambda item: item[1])
        case.shot_events(frame, ordinal, FLAT_START, events, profile.spad_off + profile.tdc_bound)


def build(case):
    """The plain case with every frame a packed dump frame over a slow write channel. Frame 0 has no
    events, so its packed frame is the shortest. Frame 1 has one count in every bin of eight channels,
    so the last-dump set tells the two frames apart, and no point leaves between the trailers."""
    case.targets = ["drops"]
    strobe_plusargs(case)
    case.plusargs.update({"awready_pct": 50, "wready_pct": 30, "bdelay_max": 40})
    profile = base_profile(shots=plain.SHOTS, period_cyc=plain.PERIOD, dither_enable=0, dither_amplitude=0,
                           dump_interval=1)

    case.startup()
    case.ready(0)
    case.program_kernel(0, [1, 2, 1], 1)
    setup_packed(case)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()
    case.scene([0], profile, Scene(ambient=0.0, targets={}))
    flat_frame(case, 1, profile)
    case.scene(range(2, 5), profile, Scene(ambient=0.0, targets={}))

    # both trailers wait, and the third boundary is held
    case.wait_sync(8)
    case.read(rm.FRAMES_STARTED, 1, 0xFFFFFFFF)
    case.idle(plain.HOLD_CYCLES)
    for addr in (rm.STATUS, rm.FRAMES_STARTED, rm.FRAMES_DONE, rm.HELD_CYCLES, rm.LF_NUMBER, rm.DMA_STATUS):
        case.read(addr)

    # then the sink takes every beat, so the two trailers leave in consecutive cycles
    case.ready(100)
    case.wait_frames(2)
    for addr in (rm.STATUS, rm.FRAMES_DONE, rm.FRAMES_STARTED, rm.HELD_CYCLES, rm.DMA_STATUS):
        case.read(addr)
    case.read_last_frame()
    case.read(rm.LF_NUMBER, 1, 0xFFFFFFFF)
    read_frame_shifts(case, [0] * 64)
    read_last_dump(case, 1, 1, True, shifts=[0] * 64)
    case.wait_frames(3)
    case.read_last_frame()
    read_last_dump(case, 2, 1, True, PACKED_MIN_BEATS, shifts=[0] * 64)
    case.finish()


if __name__ == "__main__":
    sys.exit(plain.main(sys.argv, "trailers_back_to_back_dump"))
