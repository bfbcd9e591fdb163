import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402

SEED = "ecc_address_faults_one_and_two_bits"
FRAMES = 2
# Returns only in the upper half of the bins and no ambient, so every row of groups 0 to 7 is zero
# in both buffers and a wrong-row read there returns zero data, as the row itself holds.
# (frame, channel, group, buffer xor, row xor): one buffer bit, one row bit, two row bits, and
# the buffer bit with a channel bit of the row
FAULTS = ((0, 10, 2, 1, 0), (0, 12, 1, 0, 1 << 2), (1, 20, 0, 0, 0b11), (1, 30, 5, 1, 1 << 4))


def build(case):
    case.targets = ["drops"]
    frame_profile = ecc.profile(dump_interval=1)

    ecc.start(case, frame_profile)
    targets = {channel: [(4300 + 50 * channel, 1.5)] for channel in range(64)}
    case.scene(range(FRAMES + 1), frame_profile, Scene(ambient=0.0, targets=targets))

    masks = [0] * FRAMES
    captures = []
    for frame, channel, group, buffer_xor, row_xor in FAULTS:
        bank = (channel + group) % ecc.BANKS
        row = channel << 4 | group
        drain = ecc.close_of(frame_profile) + ecc.DRAIN
        ecc.address_fault(case, "sync", frame, drain, frame, bank, row, buffer_xor, row_xor)
        ecc.peek(case, "trailer", frame, 0, "zero", frame, bank, row)
        masks[frame] |= 1 << channel
        captures.append(ecc.capture_word(frame, bank, row, ecc.address_syndrome(buffer_xor, row_xor)))

    ecc.two_frames(case, 0)
    ecc.frame_ecc(case, ce=0, ue=2, ue_mask=masks[0], dumped=True)
    case.wait_frames(FRAMES)
    ecc.frame_ecc(case, ce=0, ue=2, ue_mask=masks[1], dumped=True)
    # the readout meets channel 10 first
    ecc.totals(case, ce=0, ue=len(FAULTS), status=ecc.STATUS_UE, capture=captures[0])
    ecc.never_held(case)
    case.read_last_frame()
    case.finish()
