import os
import shutil

import pytest

import fake_bench
from lrp_model import check
from lrp_model import regmap as rm
from lrp_model.adapt import shift_counts
from lrp_model.casefiles import Observations, load_case_json, parse_apb_writes, parse_shots
from lrp_model.check import Log
from lrp_model.gen import CaseBuilder, Scene, base_profile
from lrp_model.readback import ReadModel
from lrp_model.replay import Replay

FRAMES = 8
SEED_TABLE = [c % 4 for c in range(64)]


def build(folder, profile_a, profile_b=None, mode=0, shots_table=None, scene=None, frames=FRAMES):
    case = CaseBuilder(os.path.basename(folder), "adapt_cases")
    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    if shots_table is not None:
        case.program_shots(shots_table)
    case.program_profile(profile_a)
    if profile_b is not None:
        case.program_profile(profile_b, "B")
    case.program_mode(mode)
    case.commit(reason=0, cfg_id=1)
    case.scene(range(frames + 2), profile_a, scene or Scene(ambient=0.0001))
    case.enable()
    case.wait_frames(frames)
    case.read_last_frame()
    case.read_shift_shots()
    case.read_adapt_state("A")
    case.read_adapt_state("B")
    case.finish()
    case.write_out(folder)
    fake_bench.run(folder)
    return folder


def replay_of(folder):
    replay = Replay(Observations(folder), parse_shots(os.path.join(folder, "shots.txt")), load_case_json(folder),
                    Log("replay"), parse_apb_writes(os.path.join(folder, "apb.txt"))).run()
    return replay


def edit_obs(source, target, name, edit):
    shutil.copytree(source, target)
    path = os.path.join(target, "obs", name)
    with open(path) as handle:
        lines = handle.read().splitlines()
    edit(lines)
    with open(path, "w") as handle:
        handle.write("".join(line + "\n" for line in lines))
    return target


def adapt_profile(**fields):
    settings = dict(shots=64, shift_max=2, conf_high=64, int_low=50, int_high=400)
    settings.update(fields)
    return base_profile(**settings)


STEADY = Scene(ambient=0.0001, targets={0: [(2000, 20.0)], 1: [(3000, 2.0)]}, sigma_ticks=4.0)


@pytest.fixture(scope="module")
def manual_case(tmp_path_factory):
    folder = str(tmp_path_factory.mktemp("adapt") / "adapt_manual")
    profile = adapt_profile(adapt=rm.ADAPT_MANUAL, channel_mask=(1 << 64) - 1 - (1 << 9))
    return build(folder, profile, shots_table=SEED_TABLE, scene=STEADY, frames=3)


@pytest.fixture(scope="module")
def interleave_case(tmp_path_factory):
    folder = str(tmp_path_factory.mktemp("adapt") / "adapt_interleave")
    return build(folder, adapt_profile(adapt=rm.ADAPT_AUTO), adapt_profile(adapt=rm.ADAPT_MANUAL), mode=2,
                 shots_table=SEED_TABLE, scene=STEADY)


# MANUAL SHIFTS AND THE TDC CONTRACT
def test_manual_case_passes(manual_case):
    assert check.main(["check", manual_case]) == 0


def test_manual_gates_and_withheld_events(manual_case):
    replay = replay_of(manual_case)
    frame = replay.epochs[0].frames[0]
    assert frame.snapshot.shifts == tuple(min(s, 2) for s in SEED_TABLE)
    assert frame.counts_by_shift == shift_counts(range(64))
    withheld = replay.epochs[0].withheld
    assert withheld and not replay.epochs[0].unmatched_withheld
    channels = {channel for _, _, channel, _ in withheld}
    # masked channel 9 and the channels of shift 1 and 2 lose events, those of shift 0 none
    assert 9 in channels and channels & {1, 2, 3} and not channels & {0, 4, 8}
    for number, ordinal, channel, _ in withheld:
        slot = replay.epochs[0].frames[number].fired_slots[ordinal]
        assert channel == 9 or slot % (1 << min(channel % 4, 2))


def test_gate_opened_on_an_unselected_slot_fails(manual_case, tmp_path):
    replay = replay_of(manual_case)
    frame = replay.epochs[0].frames[0]
    shot = frame.shots[1]
    on = shot["trigger"] + frame.profile.spad_on

    def edit(lines):
        index = next(i for i, line in enumerate(lines) if int(line.split()[0]) == on)
        cycle, value = lines[index].split()
        lines[index] = f"{cycle} {int(value, 16) | 1 << 2:016x}"
    assert check.main(["check", edit_obs(manual_case, str(tmp_path / "c"), "gate.txt", edit)]) == 1


def test_gate_closed_on_a_selected_slot_fails(manual_case, tmp_path):
    replay = replay_of(manual_case)
    frame = replay.epochs[0].frames[0]
    on = frame.shots[4]["trigger"] + frame.profile.spad_on

    def edit(lines):
        index = next(i for i, line in enumerate(lines) if int(line.split()[0]) == on)
        cycle, value = lines[index].split()
        lines[index] = f"{cycle} {int(value, 16) & ~(1 << 2):016x}"
    assert check.main(["check", edit_obs(manual_case, str(tmp_path / "c"), "gate.txt", edit)]) == 1


def test_presented_event_of_a_closed_gate_counts_as_gated(manual_case, tmp_path):
    # the last frame's LF set is read, so an event presented there must show in LF_GATED
    replay = replay_of(manual_case)
    read = [cycle for cycle, addr, _, _ in replay.obs.reads if addr == rm.LF_NUMBER][-1]
    last = [f for f in replay.epochs[0].frames if f.done is not None and f.done + 2 < read][-1]

    def edit(lines):
        index = next(i for i, line in enumerate(lines) if int(line.split()[1]) == last.number)
        del lines[index]
    assert check.main(["check", edit_obs(manual_case, str(tmp_path / "c"), "tdc_withheld.txt", edit)]) == 1


def test_withheld_event_of_an_open_gate_fails(manual_case, tmp_path):
    replay = replay_of(manual_case)
    shot = replay.epochs[0].frames[0].shots[0]
    channel, time = next((c, t) for c, t in shot["presented"] if c == 0)

    def edit(lines):
        lines.append(f"0 0 0 {channel} {time}")
    assert check.main(["check", edit_obs(manual_case, str(tmp_path / "c"), "tdc_withheld.txt", edit)]) == 1


def test_withheld_event_outside_every_block_fails(manual_case, tmp_path):
    def edit(lines):
        lines.append("0 0 1 9 16383")
    assert check.main(["check", edit_obs(manual_case, str(tmp_path / "c"), "tdc_withheld.txt", edit)]) == 1


def test_missing_withheld_file_fails(manual_case, tmp_path):
    target = str(tmp_path / "c")
    shutil.copytree(manual_case, target)
    os.remove(os.path.join(target, "obs", "tdc_withheld.txt"))
    assert check.main(["check", target]) == 1


def test_shift_shots_read_back(manual_case, tmp_path):
    assert check.main(["check", manual_case]) == 0

    def edit(lines):
        index = next(i for i, line in enumerate(lines) if int(line.split()[1], 16) == rm.LF_SHIFT_SHOTS + 4)
        cycle, addr, value, err = lines[index].split()
        assert int(value, 16) == 16 | 8 << 16
        lines[index] = f"{cycle} {addr} {int(value, 16) ^ 1:08x} {err}"
    assert check.main(["check", edit_obs(manual_case, str(tmp_path / "c"), "reads.txt", edit)]) == 1


# AUTO IN INTERLEAVE
def test_interleave_case_passes(interleave_case):
    assert check.main(["check", interleave_case]) == 0


def test_interleave_auto_a_manual_b(interleave_case):
    frames = replay_of(interleave_case).epochs[0].frames
    seeded = tuple(min(s, 2) for s in SEED_TABLE)
    assert len(frames) >= FRAMES
    a_frames = [f for f in frames if not f.profile_b][:4]
    b_frames = [f for f in frames if f.profile_b][:4]
    assert [f.number for f in a_frames] == [0, 2, 4, 6]
    assert [f.snapshot.shifts[0] for f in a_frames] == [0, 1, 2, 2]
    assert [f.snapshot.shifts[1] for f in a_frames] == [1, 1, 1, 1]
    assert [f.snapshot.shifts[2] for f in a_frames] == [2, 1, 0, 0]
    assert [f.snapshot.shifts[3] for f in a_frames] == [2, 1, 0, 0]
    for frame in frames:
        assert frame.adapt_tables[1] == seeded
        assert frame.staged is None if frame.profile_b else frame.staged is not None
        if frame.profile_b:
            assert frame.snapshot.shifts == seeded
        else:
            assert frame.snapshot.shifts == frame.adapt_tables[0]
    # an apply is seen from reads set up in B + 1
    epoch = replay_of(interleave_case).epochs[0]
    model = ReadModel(replay_of(interleave_case), epoch)
    boundary = epoch.frames[2].boundary
    assert model.value_at(rm.ADAPT_STATE_A, boundary + 1) & 0xF000 == 2 << 12
    assert model.value_at(rm.ADAPT_STATE_A, boundary + 2) & 0xF000 == 1 << 12
    assert model.value_at(rm.ADAPT_STATE_A, epoch.frames[0].boundary + 1) == 0


def test_adapt_state_read_fails_on_a_changed_table(interleave_case, tmp_path):
    def edit(lines):
        index = next(i for i, line in enumerate(lines) if int(line.split()[1], 16) == rm.ADAPT_STATE_B + 4)
        cycle, addr, value, err = lines[index].split()
        lines[index] = f"{cycle} {addr} {int(value, 16) ^ 1:08x} {err}"
    assert check.main(["check", edit_obs(interleave_case, str(tmp_path / "c"), "reads.txt", edit)]) == 1


# ZOOM TRACKS
def test_zoom_updates_wait_for_the_boundary_two_frames_later(tmp_path):
    profile = base_profile(shots=2, period_cyc=18000, dither_enable=0, zoom=1, manual=0, zoom_shift=0,
                           miss_limit=2)
    scene = Scene(ambient=0.0001, targets={0: [(3000, 50.0)]}, sigma_ticks=2.0)
    folder = build(str(tmp_path / "zoom_long"), profile, mode=1, scene=scene, frames=4)
    frames = replay_of(folder).epochs[0].frames
    # release 1.2 applied frame 0 at its completion, which comes before boundary 1 here
    assert frames[0].done < frames[1].boundary
    assert frames[0].echoes and frames[0].echoes[0].channel == 0
    assert not any(valid for row in frames[1].snapshot.windows for valid, _ in row)
    valid, start = frames[2].snapshot.windows[0][0]
    assert valid and start <= 3000 < start + 512
    assert check.main(["check", folder]) == 0
