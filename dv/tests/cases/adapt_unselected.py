import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import ChannelScene, fill, manual, read_frame, short_slot_profile  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402

SEED = "adapt_unselected_slot_events"
FRAMES = 8
SHIFT_MAX = 2
MARKER = 3  # the marker's cycle after the trigger, with marker_delay 2
GATE_START, GATE_END = 64, 8000
PRE_WINDOW = 1480  # inside the span before window 0 at 1,500, 32 ticks long
IN_WINDOW = 1600

# X events per slot: (cycles after the trigger, channel, delay). The SHOTS table gives channel c the
# shift c mod 4 (0, 1, 2, 2), so slot 1 selects only the channels of shift 0 and slot 2 those of 0
# and 1. CLOSE stands for the shot's close, the last cycle that still belongs to it, and AFTER for the
# cycle after it, whose event is unattributed.
CLOSE, AFTER = "close", "after"
INJECTIONS = {
    1: [(MARKER, 0, 1000), (MARKER, 1, 1000), (MARKER, 2, GATE_START), (MARKER, 3, GATE_END - 1),
        (10, 5, PRE_WINDOW), (10, 6, IN_WINDOW), (10, 4, PRE_WINDOW), (10, 8, GATE_START - 1)],
    2: [(MARKER, 1, GATE_START), (MARKER, 2, 1000), (MARKER, 5, GATE_END - 1), (MARKER, 6, PRE_WINDOW)],
    4: [(MARKER, 2, GATE_START), (MARKER, 3, GATE_END - 1), (MARKER, 7, GATE_END), (MARKER, 9, PRE_WINDOW),
        (CLOSE, 10, IN_WINDOW), (CLOSE, 11, 1000), (AFTER, 12, 1000)],
    5: [(MARKER, 1, 1000), (MARKER, 3, PRE_WINDOW), (CLOSE, 2, IN_WINDOW), (CLOSE, 4, IN_WINDOW)],
}


def build(case):
    case.targets = ["drops"]
    case.cover = ["unselected_slot_event"]
    coarse = manual(short_slot_profile(gate_start=GATE_START, gate_end=GATE_END, kernel=0), SHIFT_MAX)
    zoom = replace(coarse, zoom=1, manual=1, zoom_shift=1, kernel=1, fine_pileup=1, fine_dead_time=16)
    close = coarse.spad_off + coarse.tdc_bound

    def raw(frame, ordinal, start):
        lines = []
        for offset, channel, delay in INJECTIONS.get(ordinal, []):
            cycle = {CLOSE: close, AFTER: close + 1}.get(offset, offset)
            lines.append(("E", cycle, channel, start + delay))
        return lines

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_kernel(1, [1, 2, 3, 2, 1], 2)
    case.program_windows([((1, 1500), (1, 4000))] * 64)
    case.program_shots([channel % 4 for channel in range(64)])
    case.program_mode(2, 8)
    case.program_profile(coarse, "A")
    case.program_profile(zoom, "B")
    case.commit(reason=0, cfg_id=1)
    case.enable()

    ambient = {channel: 0.0002 for channel in range(64)}
    targets = {channel: [(1700 + 20 * channel, 1.2), (4300, 1.0)] for channel in range(64)}
    fill(case, range(FRAMES + 2), coarse, ChannelScene(ambient, targets, sigma_ticks=6.0), raw=raw)
    for frame in (2, 4, FRAMES):
        case.wait_frames(frame)
        read_frame(case, profiles="")
    case.finish()
