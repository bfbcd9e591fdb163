import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model.gen import base_profile  # noqa: E402
from packed_zeros import (GROUP_BINS, PACKED_MIN_BEATS, frame_hist, packed_length, read_dumps,  # noqa: E402
                          start_packed, strobe_plusargs)

SEED = "packed_widths_zero_to_sixteen"
SHOTS = 48  # room on the four lanes for the 66,548 events of the frame
FRAMES = 2


def width_bins():
    """(channel, bin, count) of one group per width 1 to 16. Counts up to width 10 are the largest of
    their width and the others the smallest, so both ends of a width are packed."""
    bins = []
    for width in range(1, 17):
        channel = 3 * width + 2
        group = (5 * width + 1) % 64
        count = (1 << width) - 1 if width <= 10 else 1 << (width - 1)
        bins.append((channel, GROUP_BINS * group + width % GROUP_BINS, count))
    return bins


def build(case):
    case.targets = ["drops"]
    strobe_plusargs(case)
    profile = base_profile(dump_interval=1, shots=SHOTS)
    close = profile.spad_off + profile.tdc_bound

    # every event of a bin is spread evenly over the shots, no ambient
    for ordinal in range(SHOTS):
        start = int(case.rng.integers(0, 41))
        events = []
        for channel, bin_index, count in width_bins():
            share = count // SHOTS + (ordinal < count % SHOTS)
            delay = (bin_index << profile.bin_shift) + 3
            events += [(channel, start + delay)] * share
        events.sort(key=lambda item: item[1])
        case.shot_events(0, ordinal, start, events, close)
    for frame in range(1, FRAMES + 3):
        for ordinal in range(SHOTS):
            case.shot_events(frame, ordinal, int(case.rng.integers(0, 41)), [], close)
    hist = frame_hist(case, 0, profile)
    widths = {int(v).bit_length() for v in hist.reshape(-1, GROUP_BINS).max(axis=1)}
    if widths != set(range(17)):
        raise ValueError(f"{case.name}: group widths {sorted(widths)}")

    start_packed(case, profile)
    read_dumps(case, (packed_length(hist), PACKED_MIN_BEATS))
    case.finish()
