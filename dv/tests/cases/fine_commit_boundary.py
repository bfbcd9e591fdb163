from dataclasses import replace

from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "fine_pileup_commit_boundary_offsets"


def build(case):
    case.targets = ["drops", "ids"]
    case.cover = ["commit_at_boundary"]
    profile = base_profile(dither_enable=0, dither_amplitude=0, zoom=1, manual=1, zoom_shift=1, threshold_k=96,
                           fine_pileup=1, fine_dead_time=16)
    length = profile.shots * profile.period_cyc  # frames are back to back without dither
    # each commit changes one of the two fields
    edits = [dict(fine_pileup=0), dict(fine_pileup=1, fine_dead_time=16), dict(fine_dead_time=100),
             dict(fine_dead_time=3), dict(fine_pileup=0, fine_dead_time=3), dict(fine_pileup=1)]

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_windows([((1, 1100 + 25 * channel), (1, 4200)) for channel in range(64)])
    case.write(rm.MODE, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(1110 + 25 * channel, 1.5), (1700 + 25 * channel, 1.0), (4220, 1.2)]
               for channel in range(64)}
    case.scene(range(24), profile, Scene(ambient=0.002, targets=targets, dead_ticks=32))

    case.wait_frames(1)
    cfg_id = 1
    for offset, edit in zip((-1, 0, 1, -1, 0, 1), edits):
        cfg_id += 1
        profile = replace(profile, **edit)
        case.program_profile(profile)
        # the commit completes `offset` cycles from the boundary after the next one
        case.wait_sync(length + offset)
        case.commit()
        case.read(rm.COMMIT_STATUS, cfg_id << 8, 0xFF1F)
        case.read(rm.ACTIVE_ID)
        case.wait_frames(case.trailers + 2)
        case.read_last_frame()
    case.finish()
