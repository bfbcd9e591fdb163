from dataclasses import replace

from lrp_model.gen import base_profile

SEED = "two_echoes_one_bin_apart"


def build(case):
    case.targets = ["drops"]
    radius_one = base_profile(nms_radius=1, threshold_k=16, dither_enable=0)
    radius_two = replace(radius_one, nms_radius=2)
    close = radius_one.spad_off + radius_one.tdc_bound

    case.startup()
    case.program_kernel(0, [1], 0)
    case.program_profile(radius_one)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    for frame in range(8):
        for ordinal in range(radius_one.shots):
            start = 10
            events = []
            for channel in range(64):
                first = 40 + 11 * channel
                gap = 2 if channel < 48 else 1
                strong = 3 if channel % 2 else 2
                weak = 2 if channel % 4 < 2 else 3
                events += [(channel, start + 8 * first + 3)] * strong
                events += [(channel, start + 8 * (first + gap) + 3)] * weak
                events += [(channel, start + int(case.rng.integers(0, 8192)))]
            case.shot_events(frame, ordinal, start, events, close)

    case.wait_frames(2)
    case.read_last_frame()
    case.program_profile(radius_two)
    case.commit(reason=0, cfg_id=2)
    case.wait_id(2)
    case.wait_frames(5)
    case.read_last_frame()
    case.finish()
