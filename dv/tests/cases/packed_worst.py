import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model.casefiles import Observations, read_lines  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_zeros import (GROUP_BINS, PACKED_MAX_BEATS, decode_packed, packed_length,  # noqa: E402
                          read_dumps, slot_bytes, start_packed, strobe_plusargs)

SEED = "packed_worst_every_group_full_width"
FRAMES = 2  # one on each preloaded buffer


def worst_histogram(rng):
    """Every group holds a saturated bin, so every group is 16 bits wide. Channel 0 is saturated
    throughout, and the other bins are random counts."""
    hist = rng.integers(0, 0x10000, size=(64, 1024), dtype=np.int64)
    groups = hist.reshape(64, -1, GROUP_BINS)
    where = rng.integers(0, GROUP_BINS, size=groups.shape[:2])
    for channel in range(64):
        groups[channel, np.arange(groups.shape[1]), where[channel]] = 0xFFFF
    hist[0, :] = 0xFFFF
    return hist


def build(case):
    case.targets = ["drops"]
    strobe_plusargs(case)
    profile = base_profile(dump_interval=1)
    hist = worst_histogram(case.rng)
    if packed_length(hist) != PACKED_MAX_BEATS:
        raise ValueError(f"{case.name}: the preload packs to {packed_length(hist)} beats")

    start_packed(case, profile, hist=hist)

    # no events, so each preloaded frame dumps the preload alone
    case.scene(range(FRAMES + 3), profile, Scene(ambient=0.0, targets={}))
    read_dumps(case, [PACKED_MAX_BEATS] * FRAMES)
    case.finish()


# PRELOAD JUDGE
# Run as a script on the case folder after the checker
def main(argv):
    """The preloaded frames, decoded from their slots of the final image, hold the preloaded counts
    and are exactly the stated bound long."""
    if len(argv) != 2:
        print("usage: packed_worst.py <case_dir>")
        return 2
    case_dir = argv[1]
    hist = np.zeros((64, 1024), dtype=np.int64)
    for fields in read_lines(os.path.join(case_dir, "apb.txt")):
        if fields[0] == "PRELOAD":
            hist[int(fields[1])] = [int(fields[2][4 * i:4 * i + 4], 16) for i in range(1024)]
    memory = Observations(case_dir).memory
    failures = []
    for frame in range(FRAMES):
        decoded, reason = decode_packed(slot_bytes(memory, frame, PACKED_MAX_BEATS))
        if decoded is None:
            failures.append(f"frame {frame}: packed dump does not decode: {reason}")
            continue
        _, _, bins, length = decoded
        if length != PACKED_MAX_BEATS:
            failures.append(f"frame {frame}: {length} beats, expected {PACKED_MAX_BEATS}")
        wrong = np.argwhere(bins != hist)
        if len(wrong):
            channel, index = wrong[0]
            failures.append(f"frame {frame}: {len(wrong)} bins differ from the preload, first channel "
                            f"{channel} bin {index}: {bins[channel, index]}, preloaded {hist[channel, index]}")
    for failure in failures:
        print(f"FAIL packed_worst: {failure}")
    if failures:
        return 1
    print(f"PASS packed_worst {FRAMES} frames decode to the preload at {PACKED_MAX_BEATS} beats")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
