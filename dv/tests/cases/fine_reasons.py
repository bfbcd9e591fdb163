from dataclasses import replace

from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "fine_pileup_refusals_and_edges"


def build(case):
    case.targets = ["drops"]
    profile = base_profile(zoom=1, manual=1, zoom_shift=1, threshold_k=96, fine_pileup=1, fine_dead_time=16)
    pileup = rm.PROFILE_A + rm.PILEUP

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_windows([((1, 1000 + 20 * channel), (1, 4000)) for channel in range(64)])
    case.write(rm.MODE, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(1300 + 20 * channel, 1.2), (4500, 0.8)] for channel in range(64)}
    case.scene(range(24), profile, Scene(ambient=0.002, targets=targets, dead_ticks=32))
    case.wait_frames(1)

    # reserved bits of the pile-up word read as zero
    case.write(pileup, 0xFFFFFFFF)
    case.read(pileup, 0xFF01FF01, 0xFFFFFFFF)
    case.read(rm.RUN_PROFILE + rm.PILEUP, profile.words()[rm.PILEUP], 0xFFFFFFFF)

    # refusals while frames run, each followed by a frame of the old configuration
    for tau in (0, 128, 255):
        case.program_profile(replace(profile, fine_dead_time=tau))
        case.commit(reason=rm.FINE_DEAD_TIME)
        case.wait_frames(case.trailers + 1)
    case.program_profile(replace(profile, fine_dead_time=0, pileup_enable=1, dead_time=128))
    case.commit(reason=rm.DEAD_TIME)
    case.write(rm.MODE, 2)
    case.program_profile(profile)
    case.program_profile(replace(profile, fine_dead_time=0), "B")
    case.commit(reason=rm.FINE_DEAD_TIME, profile_bit=1)
    case.write(rm.MODE, 1)
    case.wait_frames(case.trailers + 1)
    case.read_last_frame()
    case.read(rm.RUN_PROFILE + rm.PILEUP, profile.words()[rm.PILEUP], 0xFFFFFFFF)

    # release settings with a stale dead time, then both ends of the field
    cfg_id = 1
    for edited in (replace(profile, fine_pileup=0, fine_dead_time=0), replace(profile, fine_pileup=0,
                                                                              fine_dead_time=200),
                   replace(profile, fine_dead_time=1), replace(profile, fine_dead_time=127)):
        case.program_profile(edited)
        cfg_id += 1
        case.commit(reason=0, cfg_id=cfg_id)
        case.wait_id(cfg_id)
        case.wait_frames(case.trailers + 2)
        case.read_last_frame()
        case.read(rm.RUN_PROFILE + rm.PILEUP, edited.words()[rm.PILEUP], 0xFFFFFFFF)
    case.finish()
