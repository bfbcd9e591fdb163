import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import ChannelScene, auto, fewest_shots, fill, read_frame  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import base_profile  # noqa: E402

SEED = "adapt_long_frame_completes_before_boundary"
PERIOD = 18000  # the frame completes about 17,000 cycles after its close, near the next boundary
ZOOM_FRAMES = 8
NEAR, FAR = 1500, 3000  # 1,500 ticks apart, so a window on one misses the other


def build(case):
    case.targets = ["drops", "ids"]
    case.plusargs["max_cycles"] = 4000000
    case.plusargs["tready_pct"] = 30
    long_slots = dict(period_cyc=PERIOD, dither_amplitude=255, kernel=0, threshold_k=96)
    # two shots per frame, AUTO windows, no adaptive shifts
    zoom = base_profile(shots=2, zoom=1, manual=0, zoom_shift=1, miss_limit=2, **long_slots)
    # the fewest shots at SHIFT_MAX 1, 31 slots of 18,000 cycles
    adaptive = auto(base_profile(shots=fewest_shots(1), **long_slots), 1, conf_high=96, int_low=8, int_high=32)

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_shots([channel % 2 for channel in range(64)])
    case.program_mode(1, 8)
    case.program_profile(zoom)
    case.commit(reason=0, cfg_id=1)

    # the returns move between two ranges from frame to frame, so frame k's windows hold its own
    # returns only when they come from frame k - 2
    ambient = {channel: 0.0002 for channel in range(64)}
    near = ChannelScene(ambient, {c: [(NEAR + 10 * c, 20.0)] for c in range(64)}, sigma_ticks=6.0)
    far = ChannelScene(ambient, {c: [(FAR + 10 * c, 20.0)] for c in range(64)}, sigma_ticks=6.0)

    for frame in range(ZOOM_FRAMES + 1):
        fill(case, [frame], zoom, near if frame % 2 == 0 else far)
    # each frame completes before the next boundary, so ENABLE is cleared just after the last one
    case.enable()
    case.wait_frames(ZOOM_FRAMES - 1)
    case.wait_sync(8)
    case.enable(False)
    case.wait_frames(ZOOM_FRAMES)
    read_frame(case, profiles="")
    following = ZOOM_FRAMES

    # AUTO shifts: bright channels rise from their seed, dim ones fall
    case.program_mode(0, 8)
    case.program_profile(adaptive)
    case.commit(reason=0, cfg_id=2)
    strengths = {c: [(NEAR + 10 * c, 3.0 if c < 32 else 0.3)] for c in range(64)}
    fill(case, range(following, following + 5), adaptive, ChannelScene(ambient, strengths, sigma_ticks=6.0))
    case.enable()
    for frame in range(following, following + 2):
        case.wait_sync(2)
        case.read_adapt_state("A")
        case.wait_frames(frame + 1)
        case.read_adapt_state("A")
        case.read(rm.STATUS)
    case.wait_sync(2)
    case.read_adapt_state("A")
    case.enable(False)
    case.wait_frames(following + 3)
    read_frame(case)
    case.finish()
