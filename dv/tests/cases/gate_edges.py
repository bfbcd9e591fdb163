from dataclasses import replace

from lrp_model import regmap as rm
from lrp_model.gen import TICK_LIMIT, base_profile

SEED = "gate_edges_exact_ticks"
EDGE_CHANNELS = 16


def edge_events(profile, start):
    """Delays on and around every gate edge, and the last bin of the range."""
    delays = [-start, -1, 0, profile.gate_start - 1, profile.gate_start, profile.gate_start + 1,
              profile.gate_end - 1, profile.gate_end, profile.range_end - 1, profile.range_end,
              TICK_LIMIT - 1 - start]
    events = []
    for channel in range(EDGE_CHANNELS):
        for delay in delays:
            time = start + delay
            if 0 <= time < TICK_LIMIT:
                events.extend([(channel, time)] * (1 + channel % 3))
    return events


def build(case):
    case.targets = ["drops"]
    inner = base_profile(gate_start=100, gate_end=8192, range_end=8192)
    narrow = base_profile(gate_start=0, gate_end=4000, range_end=8192)
    fine = base_profile(bin_shift=0, gate_start=0, gate_end=1024, range_end=1024, spad_off=342)
    close = inner.spad_off + inner.tdc_bound

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)

    # REGISTER ACCESS ERRORS
    case.write_error(rm.ID, 0)
    case.write_error(rm.STATUS, 0)
    case.write_error(0x118, 0)
    case.write_error(rm.CTRL, 1, strobe=0x3)
    case.write_error(rm.SAFETY_CAP, 0x401)
    case.read_error(0x118)
    case.read(rm.COMMIT, 0, 0xFFFFFFFF)
    case.read(rm.SAFETY_CAP, 0x400, 0xFFFFFFFF)

    # RANGE END AT THE MEMORY LIMIT
    for shift in range(5):
        limit = 1024 << shift
        accepted = replace(base_profile(), bin_shift=shift, range_end=limit, gate_end=min(8192, limit))
        case.program_profile(accepted)
        case.commit(reason=rm.REASON_NONE, cfg_id=shift + 1)
        refused = replace(accepted, range_end=limit + 1)
        case.program_profile(refused)
        case.commit(reason=rm.BINS_MEMORY, cfg_id=shift + 1)

    # FRAMES ON EXACT EDGES
    phases = [(inner, 6), (narrow, 7), (fine, 8)]
    frame = 0
    for index, (profile, cfg_id) in enumerate(phases):
        case.program_profile(profile)
        case.commit(reason=0, cfg_id=cfg_id)
        if index == 0:
            case.enable()
        case.wait_id(cfg_id)
        for _ in range(3):
            case.wait_frames(case.trailers + 1)
            case.read_last_frame()

    # every frame carries every phase's edges, because the commit lands at a boundary of the block's choosing
    for frame in range(16):
        for ordinal in range(inner.shots):
            start = 20 + ordinal
            events = edge_events(inner, start) + edge_events(narrow, start) + edge_events(fine, start)
            raw = []
            if ordinal == 3:
                raw = [("M", close + 6, 7, 0), ("E", close + 1, 5, 300), ("E", close + 2, 6, 301)]
            case.shot_events(frame, ordinal, start, events, close, raw)
    case.finish()
