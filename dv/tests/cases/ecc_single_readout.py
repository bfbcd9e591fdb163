import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from ecc_single_accumulate import targets  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402

SEED = "ecc_single_readout_every_bit"
FRAMES = 2


def build(case):
    case.targets = ["latency", "drops"]
    near, far = targets()
    frame_profile = ecc.profile(dump_interval=1)

    ecc.start(case, frame_profile)
    scene = {channel: [(near[channel], 1.5), (far[channel], 0.8)] for channel in range(64)}
    case.scene(range(FRAMES + 1), frame_profile, Scene(ambient=0.0004, targets=scene))

    # every stored bit once in each frame, in rows that hold a return and that the last shot leaves
    # alone, just after the close
    drain = ecc.close_of(frame_profile) + ecc.DRAIN
    for frame in range(FRAMES):
        busy = ecc.last_shot_rows(case, frame, frame_profile)
        rows = [ecc.place(channel, ecc.peak_bin(delays[channel])) for delays in (near, far) for channel in range(64)]
        rows = [row for row in rows if row not in busy]
        for stored_bit in range(ecc.STORED_BITS):
            bank, row = rows[(stored_bit * 5 + frame) % len(rows)]
            ecc.flip(case, "sync", frame, drain, frame, bank, row, stored_bit)
            # the readout leaves the zero code word behind it
            ecc.peek(case, "trailer", frame, 0, "zero", frame, bank, row)

    ecc.two_frames(case, 0)
    ecc.frame_ecc(case, ce=ecc.STORED_BITS, ue=0, dumped=True)
    case.wait_frames(FRAMES)
    ecc.frame_ecc(case, ce=ecc.STORED_BITS, ue=0, dumped=True)
    ecc.totals(case, ce=FRAMES * ecc.STORED_BITS, ue=0, status=ecc.STATUS_CE)
    case.read_last_frame()
    case.finish()
