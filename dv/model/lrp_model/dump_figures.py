import sys

import numpy as np

from . import packed
from .gen import seed_of
from .packed import Header, decode_frame, pack_frame

LEVELS = (0.01, 0.1, 1.0, 10.0, 100.0)  # ambient counts per bin of the frame's binning
FRAMES = 6
RAW_BYTES = packed.RAW_BEATS * packed.BEAT_BYTES
ECHO_SIGMA = {"coarse": 1.0, "zoom": 8.0}  # return width in bins: zoom bins are 8 times finer here
ECHO_COUNTS = (50, 2000)  # counts of one return, drawn uniformly
ZOOM_SPAN = 512  # bins of each of the two windows


def echo_profile(rng, binning):
    """Expected counts of the returns of one channel: two returns anywhere in a coarse frame, one
    near the middle of each window in a zoom frame."""
    bins = np.arange(packed.BINS)
    sigma = ECHO_SIGMA[binning]
    if binning == "coarse":
        centres = rng.uniform(20, packed.BINS - 20, size=2)
    else:
        centres = [w * ZOOM_SPAN + rng.uniform(200, 312) for w in range(2)]
    profile = np.zeros(packed.BINS)
    for centre in centres:
        total = rng.uniform(*ECHO_COUNTS)
        profile += total * np.exp(-0.5 * ((bins - centre) / sigma) ** 2) / (sigma * np.sqrt(2 * np.pi))
    return profile


def scene_frame(rng, level, binning):
    expected = np.array([level + echo_profile(rng, binning) for _ in range(packed.CHANNELS)])
    return np.minimum(rng.poisson(expected), 0xFFFF)


def header(number, binning):
    return Header(cfg_id=1, frame_number=number, zoom=int(binning == "zoom"), bin_shift=3, shots=400)


def measure(binning, level, seed_name):
    rng = np.random.default_rng(seed_of(seed_name))
    sizes = []
    for number in range(FRAMES):
        bins = scene_frame(rng, level, binning)
        image = pack_frame(bins, header(number, binning))
        decoded = decode_frame(image)
        if not np.array_equal(decoded.bins, bins):
            raise AssertionError(f"{seed_name}: frame {number} does not decode to its bins")
        sizes.append(len(image))
    return sizes


def main(argv):
    print(f"packed bytes per dump frame against {RAW_BYTES:,} raw bytes, {FRAMES} frames per point, "
          f"two returns of {ECHO_COUNTS[0]} to {ECHO_COUNTS[1]} counts per channel")
    failures = 0
    for binning in ("coarse", "zoom"):
        for level in LEVELS:
            sizes = measure(binning, level, f"packed_figures_{binning}_{level}")
            mean = float(np.mean(sizes))
            print(f"FIGURE packed_bytes {binning} ambient {level:g} mean {mean:,.0f} min {min(sizes):,} "
                  f"max {max(sizes):,} ratio {mean / RAW_BYTES:.3f}")
            if not packed.MIN_BEATS * 16 <= min(sizes) <= max(sizes) <= packed.MAX_BEATS * 16:
                print(f"FAIL packed_figures: {binning} {level} outside the stated bounds")
                failures += 1
    worst = pack_frame(np.full((packed.CHANNELS, packed.BINS), 0xFFFF), header(0, "coarse"))
    zeros = pack_frame(np.zeros((packed.CHANNELS, packed.BINS), dtype=np.int64), header(0, "coarse"))
    print(f"FIGURE packed_bytes worst {len(worst):,} bound {packed.MAX_BEATS * 16:,} ratio "
          f"{len(worst) / RAW_BYTES:.4f}")
    print(f"FIGURE packed_bytes zeros {len(zeros):,} bound {packed.MIN_BEATS * 16:,}")
    if len(worst) != packed.MAX_BEATS * 16 or len(zeros) != packed.MIN_BEATS * 16:
        print("FAIL packed_figures: the extreme frames differ from the stated bounds")
        failures += 1
    if failures:
        return 1
    print("PASS packed_figures")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
