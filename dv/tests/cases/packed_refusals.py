import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_loads import (INFO_FORMAT, INFO_VALID, OFFSET, PACKED, PACKED_ALIGN, RAW, SIZE, STRIDE, load,  # noqa: E402
                          read_last_dump)

SEED = "packed_refusals_each_field"
SLOT = 98304  # elements, beyond the longest packed frame
DIMS = [(0, 1, 1024), (0, 1024, 16), (0, 16384, 2), (0, 32768, 3)]
MODS = [(3, OFFSET, 0, SLOT, 4)]
REFUSED_BIT = 1 << rm.IRQ_DMA_REFUSED


def changed(dims=None, mods=None, dim=None, field=None, value=None):
    """The table of DIMS and MODS with one field of one dimension set to `value`."""
    dims = [list(entry) for entry in (dims or DIMS)]
    if dim is not None:
        dims[dim][field] = value
    return [tuple(entry) for entry in dims], list(mods or MODS)


def refusals():
    """(dims, mods, reason) of every PACKED load that the alignment check refuses, then loads
    that break alignment and an earlier check, whose reason is the earlier one."""
    loads = [changed(dim=0, field=2, value=1020) + (PACKED_ALIGN,)]
    for dim, nudge in enumerate((4, 2, 1, 7)):
        loads.append(changed(dim=dim, field=OFFSET, value=nudge) + (PACKED_ALIGN,))
    for dim, nudge in ((1, 4), (2, 2), (3, 1)):
        loads.append(changed(dim=dim, field=STRIDE, value=DIMS[dim][1] + nudge) + (PACKED_ALIGN,))
    loads.append((DIMS, [(3, OFFSET, 0, SLOT + 4, 4)], PACKED_ALIGN))
    loads.append((DIMS, MODS + [(2, STRIDE, 1, 4, 2)], PACKED_ALIGN))
    loads.append((DIMS, MODS + [(1, SIZE, 0, 3, 2), (2, OFFSET, 0, 8, 2), (3, STRIDE, 0, 6, 2)], PACKED_ALIGN))
    loads.append(([(0, 2, 1020)] + DIMS[1:], MODS, 1))
    loads.append(changed(dim=0, field=2, value=4) + (2,))
    loads.append((changed(dim=1, field=OFFSET, value=4)[0], MODS + [(0, OFFSET, 0, 8, 2)], 4))
    return loads


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"awready_pct": 80, "wready_pct": 80, "bdelay_max": 6})
    profile = base_profile(shots=30, dump_interval=1)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    load(case, DIMS, MODS, PACKED)
    case.write(rm.DMA_CTRL, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()
    targets = {channel: [(900 + 40 * channel, 1.2)] for channel in range(64)}
    case.scene(range(8), profile, Scene(ambient=0.0003, targets=targets))

    # refused between frame 0's trailer and frame 1's close, so frames 1 and 2 keep the table
    case.wait_frames(1)
    for dims, mods, reason in refusals():
        load(case, dims, mods, PACKED, reason=reason)
    load(case, DIMS, MODS, PACKED, reason=3, count=len(MODS) << 4)
    case.read(rm.IRQ_STATUS, REFUSED_BIT, REFUSED_BIT)
    case.write(rm.IRQ_STATUS, REFUSED_BIT)

    # the same misaligned fields are accepted for RAW, which frame 3 runs
    case.wait_frames(3)
    read_last_dump(case, PACKED << 8 | INFO_VALID | 1, INFO_FORMAT | INFO_VALID | 0xFF)
    load(case, *changed(dim=1, field=OFFSET, value=4), RAW)
    case.read(rm.IRQ_STATUS, 0, REFUSED_BIT)

    # a size displacement off the grid of 8 is accepted, and so are misaligned entries past
    # NUM_DIMS and NUM_MODS, which the check does not read
    case.wait_frames(4)
    read_last_dump(case, RAW << 8 | INFO_VALID | 1, INFO_FORMAT | INFO_VALID | 0xFF)
    dims = [(0, 1, 1024), (0, 1024, 2), (0, 8192, 16), (3, 32771, 2)]
    mods = [(1, SIZE, 0, 3, 2), (2, OFFSET, 0, SLOT, 4), (2, OFFSET, 0, 5, 2)]
    load(case, dims, mods, PACKED, count=3 | 2 << 4)
    case.wait_frames(6)
    read_last_dump(case, PACKED << 8 | INFO_VALID | 1, INFO_FORMAT | INFO_VALID | 0xFF)
    case.read_last_frame()
    case.finish()
