import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import SPIKE_KERNEL, ChannelScene, auto, expect_state, fill, read_frame  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.adapt import AdaptState  # noqa: E402
from lrp_model.casefiles import Observations, load_case_json, parse_apb_writes, parse_shots  # noqa: E402
from lrp_model.check import Log  # noqa: E402
from lrp_model.gen import base_profile  # noqa: E402
from lrp_model.replay import Replay  # noqa: E402
from lrp_model.sequencer import LFSR_SEED, frame_slots  # noqa: E402

SEED = "adapt_reset_mid_traffic"
SHOTS = 128
SHIFT_MAX = 3
AMBIENT = 0.02 / (8 * SHOTS)  # counts per bin and frame at shift 0, per tick and shot

# channel groups: photons per shot of one return (0 for none), ambient on
GROUPS = (
    (range(0, 2), 540.0, True),  # saturates at shift 0
    (range(2, 10), 10.0, True),
    (range(10, 18), 3.5, True),
    (range(18, 26), 1.75, True),
    (range(26, 34), 0.75, True),
    (range(34, 42), 0.15, True),
    (range(42, 54), 0.0, True),  # dark sky
    (range(54, 58), 0.0, False),  # no light at all
    (range(58, 64), 7.0, True),
)
SATURATING = range(0, 2)

# SHOTS tables of the three epochs. Entries 4 to 7 seed SHIFT_MAX, and the saturating channels
# start at 0 every time, so each epoch saturates before they rise.
SHOTS_TABLES = [[0 if c in SATURATING else (offset + step * c) % 8 for c in range(64)]
                for offset, step in ((3, 5), (1, 3), (6, 7))]

# RESETS
# (frame the reset falls in, trailers to wait for first, slot whose events it cuts, cycles held
# low). The slots are multiples of 8, which every channel selects. The first reset comes while the
# frame before is in its readout, the second after that frame's trailer.
RESETS = ((6, 5, 24, 5), (10, 9, 48, 1))
CUT_INTO_SHOT = 100  # cycles from the first event cycle of the slot's shot to the reset
RESET_OFFSET = 2  # a RESET op after a transfer completing in cycle W pulls rst_ni low in W + 2
BLOCKED_FRAMES = 6  # whole frames the limiter refuses after each reset
SEEDED_READS = 8  # trailers after which a reset epoch still reads its seeds
LAST_FRAMES = 12


def seeded(table, shift_max=SHIFT_MAX):
    return [min(entry, shift_max) for entry in table]


def slot_offset(profile, frame, slot):
    """Cycles from the frame's boundary to one of its slots, with the LFSR advanced over every earlier
    frame of the epoch."""
    state = LFSR_SEED
    for _ in range(frame):
        _, _, state = frame_slots(0, profile, state)
    slots, _, _ = frame_slots(0, profile, state)
    return slots[slot]


def configure(case, profile, table, addressed=False):
    if not addressed:
        case.write(rm.CAL_ADDR, rm.CAL_SHOTS << 8)
    for entry in table:
        case.write(rm.CAL_DATA, entry)
    case.read(rm.CAL_ADDR, rm.CAL_SHOTS << 8, 0xFFFFFFFF)  # the index wrapped at 64
    case.program_kernel(0, SPIKE_KERNEL, 0)
    case.program_profile(profile)
    case.program_profile(replace(profile, shift_max=7), "B")  # seeds table B with the raw entries
    case.commit(reason=0, cfg_id=1)
    case.enable()


def after_release(case):
    """Transfers from the first access after release, before any configuration."""
    # The SHOTS loads that follow write CAL_DATA only, so a lost first write moves them to OFFSETS.
    case.write(rm.CAL_ADDR, rm.CAL_SHOTS << 8)
    case.read(rm.CAL_ADDR, rm.CAL_SHOTS << 8, 0xFFFFFFFF)
    case.read(rm.CAL_DATA, 0, 0xFFFFFFFF)
    case.read(rm.UNATTRIBUTED, 1, 0xFFFFFFFF)
    expect_state(case, [0] * 64, "A")
    expect_state(case, [0] * 64, "B")
    case.read(rm.LF_NUMBER, 0, 0xFFFFFFFF)
    for n in range(4):
        case.read(rm.LF_SHIFT_SHOTS + 4 * n, 0, 0xFFFFFFFF)
    case.read(rm.ID, rm.ID_VALUE, 0xFFFFFFFF)
    for addr in (rm.CTRL, rm.FRAMES_STARTED, rm.COMMIT_STATUS, rm.PROFILE_A + rm.ADAPT, rm.PROFILE_A + rm.MARKS,
                 rm.RUN_PROFILE + rm.ADAPT):
        case.read(addr, 0, 0xFFFFFFFF)


def run_epoch(case, profile, scene, table, last, blocked):
    """Frames of one epoch up to the trailer `last`, with the table reads after every trailer. After a
    reset the limiter refuses the first frames, whose results never apply, so the seeds stay."""
    first = BLOCKED_FRAMES if blocked else 0
    fill(case, range(first, last + 1), profile, scene)
    for frame in range(1, last + 1):
        case.wait_frames(frame)
        read_frame(case)
        if frame <= (SEEDED_READS if blocked else 1):
            expect_state(case, seeded(table))
        if frame == 1:
            expect_state(case, seeded(table, 7), "B")


def cut(case, profile, frame, slot, cycles, first_setup_idle):
    """Reset in the event burst of one slot's shot. The first transfer after release is set up in
    the last cycle of the internal reset, or after one idle cycle in the first cycle after it."""
    first_events = slot_offset(profile, frame, slot) + 1 + case.plusargs["marker_delay"]
    case.wait_sync(first_events + CUT_INTO_SHOT - RESET_OFFSET)
    case.read(rm.FRAMES_STARTED)
    case.reset(cycles)
    # Events in the last cycle of the internal reset and in the first after it, from the rise of
    # rst_ni. Only the second counts as unattributed.
    case.epochs[case.epoch]["global"] += [(1, 20, 300), (1, 21, 300), (2, 22, 300)]
    if first_setup_idle:
        case.idle(1)
    after_release(case)


def build(case):
    case.targets = ["drops"]
    case.cover = ["reset", "saturation"]
    case.plusargs["max_cycles"] = 2600000
    profile = auto(base_profile(shots=SHOTS, period_cyc=420, threshold_k=64), SHIFT_MAX)

    ambient = {}
    targets = {}
    for channels, photons, lit in GROUPS:
        for c in channels:
            if lit:
                ambient[c] = AMBIENT
            if photons:
                targets[c] = [(400 if photons > 100 else 1000 + 80 * c, photons)]
    scene = ChannelScene(ambient, targets)

    # FIRST EPOCH
    case.startup()
    configure(case, profile, SHOTS_TABLES[0])
    frame, trailers, slot, cycles = RESETS[0]
    run_epoch(case, profile, scene, SHOTS_TABLES[0], trailers, blocked=False)
    fill(case, [frame], profile, scene)
    cut(case, profile, frame, slot, cycles, first_setup_idle=False)

    # SECOND EPOCH, ENABLED WHILE THE LIMITER STILL REFUSES
    configure(case, profile, SHOTS_TABLES[1], addressed=True)
    frame, trailers, slot, cycles = RESETS[1]
    run_epoch(case, profile, scene, SHOTS_TABLES[1], trailers, blocked=True)
    fill(case, [frame], profile, scene)
    cut(case, profile, frame, slot, cycles, first_setup_idle=True)

    # THIRD EPOCH
    configure(case, profile, SHOTS_TABLES[2], addressed=True)
    run_epoch(case, profile, scene, SHOTS_TABLES[2], LAST_FRAMES, blocked=True)
    case.finish()


# JUDGE
def lane_span(shot, entry, marker_delay):
    """First and last lane cycle of a shot's scene events."""
    first = shot["trigger"] + 1 + marker_delay
    count = len(entry["events"]) if entry else 0
    return first, first + max(count - 1, 0) // 4, count


def judge_reset(replay, book, index, failures):
    """Where one reset fell, and whether the results staged before it would change the seeded tables."""
    epoch, following = replay.epochs[index], replay.epochs[index + 1]
    frame_number, _, slot, _ = RESETS[index]
    cut_cycle = epoch.end
    frames = epoch.frames
    where = f"reset {index + 1} at {cut_cycle}"
    if len(frames) < 2 or not following.frames:
        failures.append(f"{where}: {len(frames)} frames before it, {len(following.frames)} after")
        return
    current, previous = frames[-1], frames[-2]
    if current.number != frame_number:
        failures.append(f"{where}: falls in frame {current.number}, planned for frame {frame_number}")

    # events cut off
    cut_shots = []
    for shot in current.shots:
        entry = book[index]["shots"].get((current.number, shot["ordinal"]))
        first, last, count = lane_span(shot, entry, replay.marker_delay)
        if first < cut_cycle <= last:
            cut_shots.append((shot["slot"], count, cut_cycle - first))
    print(f"INFO {where}: frame {current.number}, shots cut (slot, events, cycles into them) {cut_shots}")
    if not any(s == slot for s, _, _ in cut_shots):
        failures.append(f"{where}: does not cut the events of slot {slot}")

    # frame before it
    if previous.close >= cut_cycle:
        failures.append(f"{where}: frame {previous.number} had not closed")
    if index == 0:
        sent = len(epoch.tail_records)
        print(f"INFO {where}: frame {previous.number} in its readout, {sent} points sent")
        if previous.done is not None or not sent or sent >= len(previous.records):
            failures.append(f"{where}: frame {previous.number} was not part way through its points "
                            f"({sent} of {len(previous.records)} sent, trailer {previous.done})")
    elif previous.done is None or previous.done >= cut_cycle:
        failures.append(f"{where}: frame {previous.number} had not sent its trailer")

    moved = [f.number for f in frames if f.adapt_tables[0] != frames[0].adapt_tables[0]]
    if not moved:
        failures.append(f"epoch {index}: no AUTO entry moved before the reset")

    # a result kept across the reset would apply at the first boundary after it on the same buffer
    state = AdaptState()
    state.tables = [list(table) for table in following.frames[0].adapt_tables]
    state.seed_id = following.frames[0].cfg_id
    state.apply(previous.staged)
    changed = [(c, old, new) for c, _, old, new in state.applied if old != new]
    print(f"INFO {where}: results of frame {previous.number} kept across it would move {len(changed)} "
          f"entries {changed[:8]}")
    if not changed:
        failures.append(f"{where}: no result staged before it would change a seeded entry")


def main(argv):
    if len(argv) != 2:
        print("usage: adapt_reset_mid_traffic.py <case_dir>")
        return 2
    case_dir = argv[1]
    case = load_case_json(case_dir)
    name = case["name"]
    book = parse_shots(os.path.join(case_dir, "shots.txt"))
    log = Log(name)
    replay = Replay(Observations(case_dir), book, case, log,
                    parse_apb_writes(os.path.join(case_dir, "apb.txt"))).run()
    failures = []
    if len(replay.epochs) != len(RESETS) + 1:
        failures.append(f"{len(replay.epochs) - 1} resets after power-on, expected {len(RESETS)}")
    else:
        for index in range(len(RESETS)):
            judge_reset(replay, book, index, failures)
        for epoch in replay.epochs[1:]:
            seeds = epoch.frames[0].adapt_tables[0] if epoch.frames else None
            if not any(f.adapt_tables[0] != seeds for f in epoch.frames):
                failures.append(f"epoch {epoch.index}: no AUTO entry moved after the reset")
    for failure in failures:
        print(f"FAIL {name}: {failure}")
    if failures:
        return 1
    print(f"PASS {name} judged {len(RESETS)} resets")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
