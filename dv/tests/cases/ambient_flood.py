from dataclasses import replace

from lrp_model.gen import base_profile

SEED = "ambient_flood_every_bin"
FLOOD_CHANNELS = range(4)
SATURATING_CHANNEL = 10
SATURATING_DELAY = 5000


def build(case):
    case.targets = ["drops"]
    case.cover = ["saturation"]
    plain = base_profile(shots=30, period_cyc=800, dither_enable=0, dither_amplitude=0, spad_off=600,
                         tdc_bound=150, threshold_k=8, ambient_start=0, ambient_length=64)
    corrected = replace(plain, pileup_enable=1, dead_time=4)
    close = plain.spad_off + plain.tdc_bound

    case.startup()
    case.program_kernel(0, [1, 1, 1], 1)
    case.program_profile(plain)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    for frame in range(8):
        for ordinal in range(plain.shots):
            events = []
            for channel in FLOOD_CHANNELS:
                # two counts in every bin above 64 per frame, spread over the shots, plus Poisson; the
                # ambient window below bin 64 stays dark so that every flooded bin clears the threshold
                bins = [b for b in range(64, 1024) if (b + ordinal) % 15 == 0]
                events += [(channel, 8 * b + int(case.rng.integers(0, 8))) for b in bins for _ in range(2)]
                extra = case.rng.poisson(0.004 * 8192)
                events += [(channel, int(t)) for t in case.rng.integers(512, 8192, size=extra)]
            if frame in (1, 5):
                events += [(SATURATING_CHANNEL, SATURATING_DELAY)] * 2200
            events.sort(key=lambda item: item[1])
            case.shot_events(frame, ordinal, 0, events, close)

    case.wait_frames(3)
    case.read_last_frame()
    case.program_profile(corrected)
    case.commit(reason=0, cfg_id=2)
    case.wait_id(2)
    case.wait_frames(7)
    case.read_last_frame()
    case.finish()
