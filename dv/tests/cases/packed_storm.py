import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from commit_storm import FAULTS, disabled_channels, random_profile, setup  # noqa: E402
from dma_rotation import HIST_BASE, POINTS_BASE  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_loads import OFFSET, PACKED, PACKED_ALIGN, RAW, SIZE, STRIDE, load, read_last_dump  # noqa: E402

SEED = "packed_storm_1000_commits_200_loads"
COMMITS = 1000
LOADS = 200
LAST_SLOT = 23000  # cycles from a frame's boundary to its last slot, at least
BUDGET = 17000  # script cycles between two trailers, well inside the shortest frame
SPAN = 1 << 20  # elements of the histogram area
INNER_STRIDE, INNER_SIZE, DIMS, MOD_TARGET = 1, 2, 3, 4


def storm_profile(rng, zoom_allowed):
    """A random profile of the commit storm that dumps every frame or every second frame, with frames
    long enough that a load after a trailer lands before the next frame closes."""
    profile = random_profile(rng, zoom_allowed)
    shots = profile.shots
    while (shots - 1) * profile.min_period < LAST_SLOT:
        shots += 1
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
    """A load that the check refuses, of any reason, with the fault it was made with."""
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


def build(case):
    case.targets = ["ids", "drops"]
    case.notes = [f"{COMMITS} commits under traffic and {LOADS} histogram loads after trailers, one accepted "
                  f"per frame"]
    case.plusargs["max_cycles"] = 3000000
    rng = case.rng
    profile = base_profile(shots=30, dump_interval=1)
    setup(case, profile)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    case.write(rm.DMA_CTRL, 3)

    targets = {channel: [(float(rng.uniform(500, 7500)), 1.0)] for channel in range(64)}
    case.scene(range(40), replace(profile, shots=40), Scene(ambient=0.0003, targets=targets), shots=40)

    # each interval between two trailers starts with a burst of loads, all refused but the last,
    # so that every load lands at W + 7 before the next frame closes, and then runs commits
    commits = loads = disabled = 0
    trailers = 1
    while commits < COMMITS:
        case.wait_frames(trailers)
        case.idle(8)
        burst = -(-(LOADS - loads) // max(1, -(-(COMMITS - commits) // 70)))
        for number in range(burst):
            if number + 1 < burst:
                refused_load(case, rng)
            else:
                form = PACKED if rng.random() < 0.5 else RAW
                load(case, *random_table(rng, form), form)
        loads += burst
        read_last_dump(case)
        spent = 0
        while commits < COMMITS and spent < BUDGET - 1500:
            mode = int(rng.integers(0, 3))
            a = storm_profile(rng, mode != 0)
            b = storm_profile(rng, True)
            case.write(rm.MODE, mode)
            fault = None
            if rng.random() < 0.15:
                fault = FAULTS[int(rng.integers(0, len(FAULTS)))]
                a = fault[1](a)
            start = len(case.ops)
            case.program_profile(a, "A")
            if mode == 2:
                case.program_profile(b, "B")
            if fault is None:
                disabled |= disabled_channels(a, b, mode)
            case.commit(reason=0 if fault is None else fault[0])
            gap = int(rng.integers(100, 300))
            case.idle(gap)
            spent += 2 * (len(case.ops) - start) + 40 + gap
            commits += 1
        trailers += 1
    if loads < LOADS:
        raise ValueError(f"packed_storm: {loads} loads, fewer than {LOADS}")
    case.write(rm.MODE, 0)
    case.program_profile(profile)
    case.commit(reason=0)
    case.wait_frames(trailers + 1)
    read_last_dump(case)
    case.finish()

    # events of disabled channels, so that the block's own gate is tested under the storm
    case.deliberate(c for c in range(64) if disabled >> c & 1)
