import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402

SEED = "ecc_single_accumulate_every_bit"
FRAMES = 2
FLIP_SLOT = 0


def targets():
    near = {channel: 600 + 37 * channel for channel in range(64)}
    far = {channel: near[channel] + 2500 + 11 * channel for channel in range(64)}
    return near, far


def build(case):
    case.targets = ["latency", "drops"]
    near, far = targets()
    frame_profile = ecc.profile(dump_interval=1)

    ecc.start(case, frame_profile)
    scene = {channel: [(near[channel], 1.5), (far[channel], 0.8)] for channel in range(64)}
    case.scene(range(FRAMES + 1), frame_profile, Scene(ambient=0.0004, targets=scene))

    # every stored bit once in each frame, each in its own row around a return
    for frame in range(FRAMES):
        later = ecc.hit_rows(case, frame, range(FLIP_SLOT + 1, ecc.SHOTS))
        for stored_bit in range(ecc.STORED_BITS):
            channel = (stored_bit + 32 * frame) % 64
            delay = (near if (stored_bit < 64) == (frame == 0) else far)[channel]
            bank, row = ecc.place(channel, ecc.peak_bin(delay))
            ecc.flip(case, "sync", frame, ecc.quiet(FLIP_SLOT), frame, bank, row, stored_bit)
            # a row that a later shot updates was rewritten as a code word by the close
            if channel >= 16 and (bank, row) in later:
                ecc.peek(case, "sync", frame, ecc.AFTER_CLOSE, "clean", frame, bank, row)

    ecc.two_frames(case, 0)
    ecc.frame_ecc(case, ce=ecc.STORED_BITS, ue=0, dumped=True)
    case.wait_frames(FRAMES)
    ecc.frame_ecc(case, ce=ecc.STORED_BITS, ue=0, dumped=True)
    ecc.totals(case, ce=FRAMES * ecc.STORED_BITS, ue=0, status=ecc.STATUS_CE)
    case.read_last_frame()
    case.finish()
