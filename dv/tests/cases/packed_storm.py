import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from commit_storm import FAULTS, disabled_channels, random_profile, setup  # noqa: E402
from dma_rotation import HIST_BASE, POINTS_BASE  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import RELEASE_IDLE, Scene  # noqa: E402
from lrp_model.sequencer import LFSR_SEED, frame_close, frame_slots  # noqa: E402
from packed_loads import OFFSET, PACKED, PACKED_ALIGN, RAW, SIZE, STRIDE, check_result, load, stage  # noqa: E402

# Each part is a case of its own, chosen by PACKED_STORM_PART, so that the parts can run in parallel.
PARTS = 4
PART = int(os.environ.get("PACKED_STORM_PART", "0"))
SEED = f"packed_storm_part_{PART}"
ACCEPTED = 50  # accepted histogram loads a part
REFUSED_SHARE = 0.3  # load frames that start with a refused load
NO_COMMIT_SHARE = 0.3  # frames without commits
INNER_STRIDE, INNER_SIZE, DIMS, MOD_TARGET = 1, 2, 3, 4
LOAD_RESULT = 7  # cycles from a DMA_LOAD write to its result
FIRST_WORD = 14  # close to pass start, as top_packed_load_sweep measured
PASS_START_SPREAD = 30  # results aimed at the pass start land within this many cycles of it
READ_AT = 100  # the last-dump set is read this long after each boundary
END_SLACK = 60  # no access completes closer than this to the next scheduled boundary
COMMIT_ROOM = 400  # a commit starts only with this much of the frame left
MAX_SHOTS = 23  # shots booked a frame, at least the most that a profile runs
TRANSFER = 2  # cycles of an APB access without wait states
COMMIT_WAIT = 8  # wait states of a COMMIT write
ACCESS_OPS = ("W", "WE", "R", "RE")


def storm_profile(rng, zoom_allowed):
    """A random profile of the commit storm at the shortest frame that the commit accepts, dumping
    every frame or every second frame."""
    profile = random_profile(rng, zoom_allowed)
    shots = -(-rm.PROCESSING_CYCLES // profile.min_period)
    return replace(profile, shots=shots, dump_interval=int(rng.integers(1, 3)))


def random_table(rng, form):
    """An accepted table of 2 to 4 dimensions and up to 4 modifiers inside the histogram area.
    A PACKED table keeps every offset, outer stride and offset or stride displacement a multiple
    of 8, and its size displacements are free."""
    step = 8 if form == PACKED else 1
    num_dims = int(rng.integers(2, 5))
    inner = int(rng.integers(1, 129)) * 8
    dims = [(step * int(rng.integers(0, 4096)), 1, inner)]
    extent = inner
    for _ in range(1, num_dims):
        size = int(rng.integers(1, 5))
        stride = extent + step * int(rng.integers(0, 64))
        dims.append((step * int(rng.integers(0, 512)), stride, size))
        extent = stride * size
    mods = []
    for _ in range(int(rng.integers(0, 5))):
        target = int(rng.integers(1, num_dims))
        param = int(rng.integers(0, 3))
        amount = int(rng.integers(1, 4)) if param == SIZE else step * int(rng.integers(1, 256))
        mods.append((target, param, 0, amount, int(rng.integers(1, 5))))
    return dims, mods


def misalign(rng, dims, mods):
    """The same table with one field that the PACKED check refuses."""
    dims = [list(dim) for dim in dims]
    mods = [list(mod) for mod in mods]
    choice = int(rng.integers(0, 4))
    nudge = int(rng.integers(1, 8))
    if choice == 0:
        dims[0][2] += nudge
    elif choice == 1:
        dims[int(rng.integers(0, len(dims)))][0] += nudge
    elif choice == 2:
        dims[int(rng.integers(1, len(dims)))][1] += nudge
    else:
        mods.append([int(rng.integers(1, len(dims))), int(rng.integers(0, 2)), 0, 8 + nudge, 2])
        mods = mods[-4:]
    return [tuple(dim) for dim in dims], [tuple(mod) for mod in mods]


def refused_load(case, rng):
    """A load that the check refuses, of any reason."""
    form = PACKED if rng.random() < 0.7 else RAW
    dims, mods = random_table(rng, form)
    kind = int(rng.integers(0, 5)) if form == PACKED else int(rng.integers(1, 5))
    if kind == 0:
        dims, mods = misalign(rng, dims, mods)
        reason = PACKED_ALIGN
    elif kind == INNER_STRIDE:
        dims[0] = (dims[0][0], 2, dims[0][2])
        reason = INNER_STRIDE
    elif kind == INNER_SIZE:
        dims[0] = (dims[0][0], 1, int(rng.integers(1, 8)))
        reason = INNER_SIZE
    elif kind == DIMS:
        load(case, dims, mods, form, reason=DIMS, count=len(mods) << 4)
        return
    else:
        mods = (mods + [(0, OFFSET, 0, 64, 2)])[-4:]
        reason = MOD_TARGET
    load(case, dims, mods, form, reason=reason)


def cycles(ops):
    """Cycles that a run of script lines takes after the access before it completed."""
    total = 0
    for op in ops:
        words = op.split()
        if words[0] in ACCESS_OPS:
            total += TRANSFER
            if words[0] == "W" and int(words[1], 16) == rm.COMMIT and int(words[2], 16) & 1:
                total += COMMIT_WAIT
        elif words[0] == "I":
            total += int(words[1])
        else:
            raise ValueError(f"packed_storm: {words[0]} inside a frame")
    return total


class Schedule:
    """The frames that the committed banks give, as the sequencer runs them: the profile of each
    frame, whether it dumps, its close and its next boundary, in cycles after its own boundary."""

    def __init__(self, profile):
        self.state = LFSR_SEED
        self.commit(0, profile, profile)

    def commit(self, mode, a, b):
        self.bank = (mode, a, b)
        self.interleave_b = False
        self.counts = [0, 0]

    def next_frame(self):
        mode, a, b = self.bank
        use_b = False
        if mode == 2:
            use_b = self.interleave_b
            self.interleave_b = not self.interleave_b
        profile = b if use_b else a
        dump = profile.dump_interval != 0 and self.counts[use_b] % profile.dump_interval == 0
        self.counts[use_b] += 1
        slots, end, self.state = frame_slots(0, profile, self.state)
        return dump, frame_close(slots, profile), end


def build(case):
    if not 1 <= PART <= PARTS:
        raise SystemExit(f"packed_storm: set PACKED_STORM_PART to 1 to {PARTS}")
    case.targets = ["ids", "drops", "one_order"]
    case.notes = [f"{ACCEPTED} accepted RAW and PACKED histogram loads landing anywhere in the frame, each "
                  f"issued once the one before is active, with refused loads and commits under traffic"]
    rng = case.rng
    profile = replace(storm_profile(rng, False), dump_interval=1)
    schedule = Schedule(profile)
    setup(case, profile)

    # DMA from frame 1, so frame 0 counts as the first frame after ENABLE
    case.wait_sync(20)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    case.write(rm.DMA_CTRL, 3)
    schedule.next_frame()

    # A load is made only when every dump frame that could take the one before has passed its pass
    # start, and it flips FORMAT, so the LD_INFO reads tell which table each dump frame ran. The
    # last-dump set is read after each boundary, which is after the trailer of the frame two back.
    active = RAW
    loads = waits = frames = disabled = 0
    kinds = {"pass start": 0, "between frames": 0, "mid-pass": 0}
    while loads < ACCEPTED or waits:
        frames += 1
        dump, close, end = schedule.next_frame()
        case.wait_sync(READ_AT)
        case.read(rm.LD_NUMBER)
        start = len(case.ops)
        case.read(rm.LD_INFO)
        case.read(rm.LD_LENGTH)
        case.read(rm.LD_NUMBER)

        if loads < ACCEPTED and not waits:
            if rng.random() < REFUSED_SHARE:
                refused_load(case, rng)
            form = PACKED if active == RAW else RAW
            stage(case, *random_table(rng, form), form)
            now = READ_AT + cycles(case.ops[start:])
            kind = ("pass start", "between frames", "mid-pass")[int(rng.choice(3, p=(0.35, 0.15, 0.5)))]
            if kind == "pass start":
                result = close + FIRST_WORD + int(rng.integers(-PASS_START_SPREAD, PASS_START_SPREAD + 1))
            elif kind == "between frames":
                result = int(rng.integers(close + FIRST_WORD + PASS_START_SPREAD + 1, end - END_SLACK - 12))
            else:
                result = int(rng.integers(now + TRANSFER + LOAD_RESULT, close - PASS_START_SPREAD))
            kinds[kind] += 1
            case.idle(result - LOAD_RESULT - now - TRANSFER)
            case.write(rm.DMA_LOAD, 0)
            case.idle(8)
            check_result(case, 0)
            case.read(rm.STATUS)
            active = form
            loads += 1
            waits = 2 if dump and result >= close - PASS_START_SPREAD else 1

        # commits while the frame has room, none in some frames so that an interval of 2 skips a dump
        for _ in range(0 if rng.random() < NO_COMMIT_SHARE else int(rng.integers(1, 12))):
            if READ_AT + cycles(case.ops[start:]) + COMMIT_ROOM > end - END_SLACK:
                break
            mode = int(rng.integers(0, 3))
            a = storm_profile(rng, mode != 0)
            b = storm_profile(rng, True)
            case.write(rm.MODE, mode)
            fault = None
            if rng.random() < 0.15:
                fault = FAULTS[int(rng.integers(0, len(FAULTS)))]
                a = fault[1](a)
            case.program_profile(a, "A")
            if mode == 2:
                case.program_profile(b, "B")
            case.commit(reason=0 if fault is None else fault[0])
            if fault is None:
                disabled |= disabled_channels(a, b, mode)
                schedule.commit(mode, a, b)
            case.idle(int(rng.integers(100, 300)))
        if READ_AT + cycles(case.ops[start:]) > end - END_SLACK:
            raise ValueError(f"packed_storm: frame {frames} runs into the next boundary")
        if dump and waits:
            waits -= 1

    # two more frames, so that the last dump frames are read
    for _ in range(2):
        frames += 1
        schedule.next_frame()
        case.wait_sync(READ_AT)
        for addr in (rm.LD_NUMBER, rm.LD_INFO, rm.LD_LENGTH, rm.LD_NUMBER):
            case.read(addr)
    case.notes.append(f"{frames + 1} frames; loads aimed at " + ", ".join(f"{kinds[k]} {k}" for k in kinds))
    case.plusargs["max_cycles"] = RELEASE_IDLE + 30000 * (frames + 4)
    case.finish()

    targets = {channel: [(float(rng.uniform(500, 7500)), 1.0)] for channel in range(64)}
    case.scene(range(frames + 4), replace(profile, shots=MAX_SHOTS), Scene(ambient=0.0003, targets=targets),
               shots=MAX_SHOTS)

    # events of disabled channels, so that the block's own gate is tested under the storm
    case.deliberate(c for c in range(64) if disabled >> c & 1)
