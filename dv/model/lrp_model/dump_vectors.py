import os
import sys

import numpy as np

from . import packed
from .gen import seed_of
from .packed import Header, PackedError, decode_frame, pack_frame

SEED = "sw_decoder_vectors"
RANDOM_FRAMES = 12


def random_header(rng, **fields):
    values = dict(cfg_id=int(rng.integers(0, 256)), frame_number=int(rng.integers(0, 1 << 32)),
                  profile_b=int(rng.integers(0, 2)), zoom=int(rng.integers(0, 2)), adapt=int(rng.integers(0, 3)),
                  spatial=int(rng.integers(0, 2)), pileup=int(rng.integers(0, 2)),
                  fine_pileup=int(rng.integers(0, 2)), bin_shift=int(rng.integers(0, 8)),
                  zoom_shift=int(rng.integers(0, 4)), shots=int(rng.integers(1, 1 << 16)),
                  fired=tuple(int(v) for v in rng.integers(0, 1 << 16, size=8)),
                  shifts=tuple(int(v) for v in rng.integers(0, 8, size=64)))
    values.update(fields)
    return Header(**values)


def random_bins(rng, kind):
    if kind == "uniform":
        return rng.integers(0, 1 << 16, size=(64, 1024))
    if kind == "spikes":
        bins = rng.poisson(0.05, size=(64, 1024))
        bins[rng.integers(0, 64, 200), rng.integers(0, 1024, 200)] = rng.integers(1, 1 << 16, 200)
        return bins
    bins = np.minimum(rng.poisson(kind, size=(64, 1024)), 0xFFFF)
    bins[rng.integers(0, 64, 8), rng.integers(0, 1024, 8)] = 0xFFFF
    return bins


def flip(image, bit):
    data = bytearray(image)
    data[bit // 8] ^= 1 << bit % 8
    return bytes(data)


def every_width(rng):
    bins = np.zeros((64, 1024), dtype=np.int64)
    for channel in range(64):
        for group in range(64):
            width = (3 * channel + group) % 17
            if width:
                counts = rng.integers(0, 1 << width, size=16)
                counts[rng.integers(0, 16)] |= 1 << (width - 1)
                bins[channel, 16 * group:16 * group + 16] = counts
    return bins


def vectors(rng):
    """(name, slot bytes, intended result) of every image the decoder test reads."""
    images = []
    kinds = [0.01, 0.1, 1.0, 10.0, 100.0, 1000.0, "uniform", "spikes"]
    for n in range(RANDOM_FRAMES):
        bins = random_bins(rng, kinds[n % len(kinds)])
        image = pack_frame(bins, random_header(rng))
        images.append((f"random_{n}", image + bytes(16 * int(rng.integers(0, 64))), 0))
    zeros = pack_frame(np.zeros((64, 1024), dtype=np.int64), random_header(rng))
    worst = pack_frame(np.full((64, 1024), 0xFFFF), random_header(rng))
    images += [("zeros", zeros, 0), ("worst", worst, 0), ("widths", pack_frame(every_width(rng), random_header(rng)), 0)]

    # a short frame over an older, longer one in the same slot
    older = pack_frame(random_bins(rng, 10.0), random_header(rng, frame_number=1000, cfg_id=7))
    newer = pack_frame(random_bins(rng, 0.1), random_header(rng, frame_number=1004, cfg_id=7))
    images.append(("short_over_long", newer + older[len(newer):], 0))
    images.append(("stale_trailer", newer[:-16] + older[len(newer) - 16:], packed.STALE_TRAILER))
    images.append(("stale_trailer_moved", newer[:-16] + older[-16:] + older[len(newer):], packed.STALE_TRAILER))

    middle = pack_frame(random_bins(rng, 1.0), random_header(rng))
    for size in (0, 15, 16, 48, 64, 80, len(middle) // 3, len(middle) - 16, len(middle) - 1):
        images.append((f"truncated_{size}", middle[:size], packed.TRUNCATED))
    images.append(("truncated_zeros", zeros[:-16], packed.TRUNCATED))
    images.append(("truncated_worst", worst[:-1], packed.TRUNCATED))
    images.append(("version", flip(middle, 1), packed.BAD_VERSION))
    images.append(("version_zero", flip(middle, 0), packed.BAD_VERSION))
    images.append(("channel_count", flip(middle, 64 + 6), packed.BAD_HEADER))
    images.append(("bin_count", flip(middle, 80 + 3), packed.BAD_HEADER))
    images.append(("header_reserved", flip(middle, 120), packed.BAD_HEADER))
    images.append(("shift_spare_bit", flip(middle, 256 + 4 * 17 + 3), packed.BAD_HEADER))
    wide = zeros
    for bit in range(5):
        wide = flip(wide, 512 + bit) if (17 >> bit) & 1 else wide
    images.append(("width_17", wide, packed.BAD_WIDTH))
    images.append(("width_31", flip(flip(flip(flip(flip(zeros, 512), 513), 514), 515), 516), packed.BAD_WIDTH))
    images.append(("width_not_least", flip(zeros, 512), packed.BAD_WIDTH))  # width 1 with all counts 0
    images.append(("padding", flip(zeros, 512 + 320), packed.BAD_PADDING))
    last = 8 * (len(middle) - 16)
    images.append(("trailer_number", flip(middle, last + 16), packed.STALE_TRAILER))
    images.append(("trailer_id", flip(middle, last + 8), packed.STALE_TRAILER))
    images.append(("trailer_version", flip(middle, last + 2), packed.STALE_TRAILER))
    images.append(("trailer_reserved", flip(middle, last + 64), packed.STALE_TRAILER))
    images.append(("length_mismatch", flip(middle, last + 50), packed.LENGTH_MISMATCH))
    return images


def write_vectors(folder, seed_name=SEED):
    """Slot images, the model's bins of each decodable one, and a list of the expected results."""
    os.makedirs(folder, exist_ok=True)
    rng = np.random.default_rng(seed_of(seed_name))
    rows = []
    refusals = 0
    for name, image, intended in vectors(rng):
        with open(os.path.join(folder, f"{name}.img"), "wb") as handle:
            handle.write(image)
        try:
            decoded = decode_frame(image)
        except PackedError as error:
            if error.code != intended:
                raise ValueError(f"{name}: the model refuses it as {error}, the image was built for code "
                                 f"{intended}")
            rows.append(f"{name} {error.code}")
            refusals += 1
            continue
        if intended:
            raise ValueError(f"{name}: the model decodes it, the image was built for code {intended}")
        header = decoded.header
        with open(os.path.join(folder, f"{name}.bins"), "wb") as handle:
            handle.write(decoded.bins.astype("<u2").tobytes())
        fields = [header.version, header.cfg_id, header.frame_number, header.profile_b, header.zoom, header.adapt,
                  header.spatial, header.pileup, header.fine_pileup, header.bin_shift, header.zoom_shift,
                  header.channels, header.bins, header.shots, *header.fired, decoded.length]
        rows.append(f"{name} 0 " + " ".join(str(v) for v in fields) + " " + "".join(str(s) for s in header.shifts))
    with open(os.path.join(folder, "vectors.txt"), "w") as handle:
        handle.write(f"{len(rows)}\n")
        handle.writelines(row + "\n" for row in rows)
    return len(rows), refusals


def main(argv):
    if len(argv) != 2:
        print("usage: python3 -m lrp_model.dump_vectors <folder>")
        return 2
    total, refusals = write_vectors(argv[1])
    print(f"wrote {total} images, {refusals} of them malformed, codes "
          f"{', '.join(f'{code} {name}' for code, name in packed.ERROR_NAMES.items())}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
