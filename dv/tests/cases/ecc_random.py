import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402

SEED = "ecc_random_single_flips"
FRAMES = 10
FLIPPED_FRAMES = 8
PER_FRAME = 6  # flips in accumulating rows and again before the readout, each frame


def build(case):
    case.targets = ["drops"]
    frame_profile = ecc.profile(dump_interval=1)

    ecc.start(case, frame_profile)
    targets = {channel: [(500 + 97 * channel, 1.2), (6000 + 13 * channel, 0.6)] for channel in range(64)}
    case.scene(range(FRAMES + 2), frame_profile, Scene(ambient=0.0006, targets=targets))

    # distinct rows for each frame, so that no row holds two flips at once
    for frame in range(FLIPPED_FRAMES):
        accumulating = ecc.spread_rows(PER_FRAME, case.rng)
        busy = ecc.last_shot_rows(case, frame, frame_profile)
        before_readout = ecc.spread_rows(PER_FRAME, case.rng, exclude=set(accumulating) | busy)
        for bank, row in accumulating:
            slot = int(case.rng.integers(0, ecc.SHOTS - 1))
            stored_bit = int(case.rng.integers(0, ecc.STORED_BITS))
            ecc.flip(case, "sync", frame, ecc.quiet(slot), frame % 2, bank, row, stored_bit)
        for bank, row in before_readout:
            stored_bit = int(case.rng.integers(0, ecc.STORED_BITS))
            ecc.flip(case, "sync", frame, ecc.close_of(frame_profile) + ecc.DRAIN, frame % 2, bank, row, stored_bit)

    case.enable()
    for frame in range(FRAMES):
        case.wait_frames(frame + 1)
        ecc.frame_ecc(case, ce=2 * PER_FRAME if frame < FLIPPED_FRAMES else 0, ue=0, dumped=True)
    ecc.totals(case, ce=2 * PER_FRAME * FLIPPED_FRAMES, ue=0, status=ecc.STATUS_CE)
    ecc.never_held(case)
    case.read_last_frame()
    case.finish()
