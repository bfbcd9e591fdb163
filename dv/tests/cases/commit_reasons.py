from dataclasses import replace

from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "commit_reasons_every_code"


def faults(profile):
    """One profile A for each refusal code, every lower check passing."""
    return [
        (rm.GATE_RANGE, replace(profile, gate_start=profile.gate_end)),
        (rm.BINS_MEMORY, replace(profile, bin_shift=2)),
        (rm.FRAME_SHORT, replace(profile, shots=20)),
        (rm.SPAD_LATE, replace(profile, spad_off=700)),
        (rm.SLOT_SHORT, replace(profile, tdc_bound=500)),
        (rm.DEAD_TIME, replace(profile, pileup_enable=1, dead_time=128)),
        (rm.ZERO_SHOTS, replace(profile, shots=0)),
        (rm.KERNEL, replace(profile, kernel=3)),
        (rm.FIELD_RANGE, replace(profile, ambient_start=1000, ambient_length=25)),
    ]


def build(case):
    case.targets = ["drops"]
    profile = base_profile()
    zoom = replace(profile, zoom=1, manual=1, zoom_shift=2)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.write(rm.KERNEL_META + 12, 0)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(2000 + 40 * channel, 1.2)] for channel in range(64)}
    case.scene(range(6), profile, Scene(ambient=0.0003, targets=targets))
    case.wait_frames(1)

    # every refusal while frames run, each followed by the accepted profile again
    for reason, bad in faults(profile):
        case.program_profile(bad)
        case.commit(reason=reason)
        case.program_profile(profile)
    windows = [((1, 7000), (0, 0)) for _ in range(64)]
    case.program_windows(windows)
    case.write(rm.MODE, 1)
    case.program_profile(zoom)
    case.commit(reason=rm.ZOOM_WINDOW)

    # profile B fails in INTERLEAVE with profile A valid
    case.program_windows([((0, 0), (0, 0)) for _ in range(64)])
    case.write(rm.MODE, 2)
    case.program_profile(profile)
    case.program_profile(replace(profile, shots=0), "B")
    case.commit(reason=rm.ZERO_SHOTS, profile_bit=1)

    case.write(rm.MODE, 0)
    case.commit(reason=0, cfg_id=2)
    case.wait_frames(3)
    case.read_last_frame()
    case.finish()
