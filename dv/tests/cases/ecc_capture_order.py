import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402

SEED = "ecc_capture_lowest_bank"
FRAMES = 2
# The four bins of a readout cycle have their rows in four banks and are the first lanes of those
# rows, so the readout decodes the rows of bins 129 and 131 of channel 20 (banks 5 and 13) in one
# cycle. Channel 21 comes later. Returns are only in the upper half of the bins, with no ambient.
SAME_CYCLE = ((20, 131, (0, 1)), (20, 129, (64, 65)))  # channel, bin, flipped bits
LATER = (21, 200, (10, 50))
CAPTURED = 1  # the lower bank of the two


def build(case):
    case.targets = ["drops"]
    frame_profile = ecc.profile(dump_interval=1)

    ecc.start(case, frame_profile)
    targets = {channel: [(4300 + 50 * channel, 1.5)] for channel in range(64)}
    case.scene(range(FRAMES + 1), frame_profile, Scene(ambient=0.0, targets=targets))

    drain = ecc.close_of(frame_profile) + ecc.DRAIN
    captures = []
    for channel, bin_index, bits in SAME_CYCLE + (LATER,):
        bank, row = ecc.place(channel, bin_index)
        ecc.flip(case, "sync", 0, drain, 0, bank, row, *bits)
        captures.append(ecc.capture_word(0, bank, row, ecc.flip_syndrome(*bits)))

    ecc.two_frames(case, 0)
    ecc.frame_ecc(case, ce=0, ue=3, ue_mask=1 << 20 | 1 << 21, dumped=True)
    case.wait_frames(FRAMES)
    ecc.frame_ecc(case, ce=0, ue=0, dumped=True)
    ecc.totals(case, ce=0, ue=3, status=ecc.STATUS_UE, capture=captures[CAPTURED])
    ecc.never_held(case)
    case.read_last_frame()
    case.finish()
