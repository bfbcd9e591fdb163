from dataclasses import replace

from lrp_model.gen import Scene, base_profile

SEED = "range_accuracy_three_targets"
FRAMES = 16


def build(case):
    case.targets = ["range", "drops"]
    plain = base_profile(threshold_k=96)
    corrected = replace(plain, pileup_enable=1, dead_time=16, centroid=1)

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_profile(plain)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {}
    for channel in range(64):
        delays = []
        while len(delays) < 3:
            delay = float(case.rng.uniform(300, 7000))
            if all(abs(delay - other) > 600 for other in delays):
                delays.append(delay)
        targets[channel] = [(delay, float(case.rng.uniform(0.6, 1.6))) for delay in delays]
    case.scene(range(FRAMES + 3), plain, Scene(ambient=0.002, targets=targets))

    case.wait_frames(FRAMES // 2)
    case.program_profile(corrected)
    case.commit(reason=0, cfg_id=2)
    case.wait_frames(FRAMES)
    case.read_last_frame()
    case.finish()
