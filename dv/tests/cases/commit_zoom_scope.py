from dataclasses import replace

from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "commit_zoom_scope_by_mode"
COARSE, ZOOM, INTERLEAVE = 0, 1, 2

# Both windows fit a zoom shift of 0 under range_end 8,192. Window 1 is late for a shift of 1 or
# more there, and fits a shift of 2 under range_end 12,000.
WINDOWS = [((1, 5500), (1, 7200)) for _ in range(64)]


def run_frames(case, cfg_id, count):
    """Wait for the ID, let count more frames close and read the last one."""
    case.wait_id(cfg_id)
    case.wait_frames(case.trailers + count)
    case.read_last_frame()


def build(case):
    case.targets = ["drops", "ids"]
    plain = base_profile()
    late = base_profile(zoom=1, manual=1, zoom_shift=2)
    late_coarse = replace(late, zoom=0)
    long_range = replace(late, bin_shift=4, range_end=12000)
    short_shift = base_profile(zoom=1, manual=1, zoom_shift=0)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_windows(WINDOWS)
    case.program_profile(plain)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(2000 + 40 * channel, 1.2), (5600 + 4 * channel, 1.5), (7300 + 4 * channel, 1.5)]
               for channel in range(64)}
    case.scene(range(12), plain, Scene(ambient=0.0003, targets=targets))

    # COARSE ignores the ZOOM bit, so A's late window passes
    case.program_profile(late)
    case.commit(reason=0, cfg_id=2)

    # ZOOM bins A by zoom whatever its ZOOM bit
    case.write(rm.MODE, ZOOM)
    case.program_profile(late_coarse)
    case.commit(reason=rm.ZOOM_WINDOW, cfg_id=2)

    run_frames(case, 2, 2)

    # INTERLEAVE, A coarse with its late window, B zoom on the same windows under a longer range
    case.write(rm.MODE, INTERLEAVE)
    case.program_profile(late_coarse)
    case.program_profile(long_range, "B")
    case.commit(reason=0, cfg_id=3)
    run_frames(case, 3, 4)

    # B late with ZOOM set fails as B, then passes with ZOOM clear
    case.program_profile(late, "B")
    case.commit(reason=rm.ZOOM_WINDOW, cfg_id=3, profile_bit=1)
    case.program_profile(late_coarse, "B")
    case.commit(reason=0, cfg_id=4)
    run_frames(case, 4, 2)

    # ZOOM leaves B unchecked
    case.write(rm.MODE, ZOOM)
    case.program_profile(short_shift)
    case.program_profile(late, "B")
    case.commit(reason=0, cfg_id=5)
    run_frames(case, 5, 2)
    case.finish()
