import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.casefiles import Observations  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402
from packed_loads import INFO_FORMAT, INFO_VALID, PACKED, ROTATION_DIMS, ROTATION_MODS, load, read_last_dump  # noqa: E402
from spatial_latency import LONG_RANGE  # noqa: E402
from spatial_scenes import GATE_TWO, GAUSS, spatial_profile  # noqa: E402

SEED = "packed_latency_long_range_cols8"
FRAMES = 7
DUMP_INTERVAL = 3  # dump frames 0, 3 and 6 on both buffers, the others are the reference


def build(case):
    case.targets = ["latency", "drops"]
    case.notes = ["readout stalls: run this file on the case folder after the checker"]
    profile = spatial_profile(GAUSS, gate=GATE_TWO, nms_radius=1, dump_interval=DUMP_INTERVAL, **LONG_RANGE)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    load(case, ROTATION_DIMS, ROTATION_MODS, PACKED)
    case.write(rm.DMA_CTRL, 1)
    case.program_mode(0, 8)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # more returns than echo slots in every channel, so each channel sends four points
    targets = {channel: [(2200 + 2600 * n + 5 * channel, 1.5) for n in range(5)] for channel in range(64)}
    case.scene(range(FRAMES + 2), profile, Scene(ambient=0.0003, targets=targets, dead_ticks=254))

    case.wait_frames(FRAMES)
    case.enable(False)
    read_last_dump(case, PACKED << 8 | INFO_VALID | 1, INFO_FORMAT | INFO_VALID | 0xFF)
    case.read_last_frame()
    case.finish()


# READOUT STALLS
# The readout is not seen at the ports, but every cycle it loses delays the points of the channels
# read after it. Each channel's first point is timed from its frame's last trigger, and a dump
# frame's channel is late by its time less the time of that channel in the frames without a dump,
# which read the same scene with the dump side idle. The earliest channel's lateness is the wait
# for the first word, and the stall cycles of the readout are the largest lateness of any channel
# beyond it. With SPATIAL at COLS 8 the first points leave only once nine channels have been read,
# so a stall inside the first nine channels counts as a wait for the first word.
def frame_offsets(obs):
    """(dump, {channel: cycles from the frame's last trigger to the channel's first point})."""
    frames = []
    points = []
    for cycle, word, _ in obs.records:
        if not word >> 63:
            points.append((cycle, word))
            continue
        number = len(frames)
        start = obs.syncs[number]
        end = obs.syncs[number + 1] if number + 1 < len(obs.syncs) else cycle
        fired = [t for t in obs.triggers if start <= t < end]
        first = {}
        for when, point in points:
            first.setdefault(point >> 44 & 0x3F, when - fired[-1])
        frames.append((word >> 53 & 1, first))
        points = []
    return frames


def readout_stalls(case_dir):
    """(stall cycles, first-word wait) of the worst dump frame, with the frame counts."""
    frames = frame_offsets(Observations(case_dir))
    reference = {}
    for dump, first in frames:
        if not dump:
            for channel, offset in first.items():
                reference[channel] = min(offset, reference.get(channel, offset))
    dumps = [first for dump, first in frames if dump]
    if not dumps or len(reference) < 64 or any(len(first) < 64 for first in dumps):
        raise SystemExit(f"FAIL readout stalls: {len(dumps)} dump frames and {len(frames) - len(dumps)} others, "
                         f"each needs a point in every channel")
    stalls = wait = 0
    for first in dumps:
        late = [offset - reference[channel] for channel, offset in first.items()]
        stalls = max(stalls, max(late) - min(late))
        wait = max(wait, min(late))
    return stalls, wait, len(dumps), len(frames) - len(dumps)


def main(argv):
    if len(argv) != 2:
        print("usage: packed_latency.py <case_dir>")
        return 2
    stalls, wait, dumps, others = readout_stalls(argv[1])
    print(f"TARGET readout_stall_cycles {stalls} 0 {'ok' if stalls == 0 else 'MISS'}")
    print(f"INFO first_word_wait_cycles {wait} dump_frames {dumps} reference_frames {others}")
    return 0 if stalls == 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
