from dataclasses import replace

from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "commit_boundary_offsets"


def build(case):
    case.targets = ["drops", "ids"]
    case.cover = ["commit_at_boundary"]
    profile = base_profile(dither_enable=0, dither_amplitude=0)
    length = profile.shots * profile.period_cyc  # frames are back to back without dither

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(1500 + 40 * channel, 1.2)] for channel in range(64)}
    case.scene(range(20), profile, Scene(ambient=0.0003, targets=targets))

    case.wait_frames(1)
    cfg_id = 1
    for offset in (-1, 0, 1, -1, 0, 1):
        cfg_id += 1
        case.program_profile(replace(profile, threshold_k=40 + 8 * cfg_id))
        # the commit completes `offset` cycles from the boundary after the next one
        case.wait_sync(length + offset)
        case.commit()
        case.read(rm.COMMIT_STATUS, cfg_id << 8, 0xFF1F)
        case.read(rm.ACTIVE_ID)
        case.wait_frames(case.trailers + 2)
        case.read_last_frame()

    # two commits before one boundary: the first ID never runs
    case.program_profile(replace(profile, threshold_k=32))
    case.commit(reason=0, cfg_id=cfg_id + 1)
    case.program_profile(replace(profile, threshold_k=36))
    case.commit(reason=0, cfg_id=cfg_id + 2)
    case.wait_id(cfg_id + 2)
    case.wait_frames(case.trailers + 2)
    case.read_last_frame()
    case.finish()
