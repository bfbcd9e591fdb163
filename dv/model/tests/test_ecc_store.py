import os
import shutil
from dataclasses import replace

import pytest

import fake_bench
from lrp_model import check, ecc
from lrp_model import regmap as rm
from lrp_model.casefiles import Observations, load_case_json, parse_apb_writes, parse_shots
from lrp_model.check import Log
from lrp_model.gen import RELEASE_IDLE, CaseBuilder, base_profile
from lrp_model.histstore import read_faults, spread_flags
from lrp_model.process import Snapshot, channel_weights, filtered_channels
from lrp_model.records import decode_trailer
from lrp_model.replay import Replay

CHANNEL = 5
DELAY = 2000  # ticks, bin 250 at a bin shift of 3
PEAK = [(249, 10), (250, 30), (251, 10)]
BIN = 250
LANE = ecc.locate(CHANNEL, BIN)[2]
MIDDLE = 8000  # cycles after a boundary, between shot 0 and the last shot
PROFILE = base_profile(dither_enable=0, dither_amplitude=0)
FRAMES = 4
HIST_BASE = 0x10000000


def peak_events(start):
    events = []
    for bin_index, count in PEAK:
        events += [(CHANNEL, start + (bin_index << 3))] * count
    return events


def build(folder, plant=None, late_shot=True, frames=FRAMES, odd_frames=True, reads=None, ambiguous=False,
          burst=0, dump=False):
    """Frames with a peak on one channel in shot 0 and, with late_shot, in the last shot too."""
    case = CaseBuilder(os.path.basename(folder), "ecc_store")
    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    if dump:
        case.write(rm.DMA_HIST_BASE, HIST_BASE)
        case.write(rm.DMA_CTRL, 1)
    case.program_profile(replace(PROFILE, dump_interval=1) if dump else PROFILE)
    case.commit(reason=0, cfg_id=1)
    close = PROFILE.spad_off + PROFILE.tdc_bound
    for frame in range(frames + 2):
        for ordinal in range(PROFILE.shots):
            busy = ordinal == 0 or (late_shot and ordinal == PROFILE.shots - 1)
            events = peak_events(8) if busy and (odd_frames or frame % 2 == 0) else []
            if burst and ordinal == 0:
                events = [(CHANNEL, 8 + (BIN << 3))] * burst
            case.shot_events(frame, ordinal, 8, events, close)
    if reads:
        reads(case)
    case.enable()
    if dump:
        case.wait_frames(1)
        case.read_last_frame()
        case.read_ecc()
    case.wait_frames(frames)
    case.read_last_frame()
    case.read_ecc()
    case.finish()
    if plant:
        plant(case)
    case.write_out(folder)
    bench = fake_bench.run(folder)
    assert bool(bench.log.failures) == ambiguous, bench.log.failures
    return folder


def replay_of(folder, log=None):
    return Replay(Observations(folder), parse_shots(os.path.join(folder, "shots.txt")), load_case_json(folder),
                  log or Log("replay"), parse_apb_writes(os.path.join(folder, "apb.txt")),
                  faults=read_faults(os.path.join(folder, "faults.txt"))).run()


def run_check(folder):
    return check.main(["check", folder])


def frames_of(folder):
    return replay_of(folder).epochs[0].frames


@pytest.fixture(scope="module")
def clean(tmp_path_factory):
    return build(str(tmp_path_factory.mktemp("ecc") / "clean"))


@pytest.fixture(scope="module")
def clean_frames(clean):
    return frames_of(clean)


def planted(tmp_path_factory, name, plant, **options):
    return build(str(tmp_path_factory.mktemp("ecc") / name), plant, **options)


# SINGLE FLIPS
@pytest.fixture(scope="module")
def single_accumulating(tmp_path_factory):
    return planted(tmp_path_factory, "single_accumulating",
                   lambda case: case.flip_bin("sync", 0, MIDDLE, 0, CHANNEL, BIN, 16 * LANE + 3))


def test_fault_free_case_is_unchanged(clean, clean_frames):
    assert run_check(clean) == 0
    assert not os.path.exists(os.path.join(clean, "obs", "faults.txt"))
    for frame in clean_frames:
        assert frame.ecc.reads == [] and frame.ue_mask == 0 and not frame.trailer >> 56 & 1
        assert frame.hist[CHANNEL][BIN] == 60


def test_single_flip_in_an_accumulating_row(single_accumulating, clean_frames, capsys):
    frames = frames_of(single_accumulating)
    assert [(f.ecc.ce, f.ecc.ue) for f in frames[:4]] == [(1, 0), (0, 0), (0, 0), (0, 0)]
    read = frames[0].ecc.reads[0]
    assert (read.buffer, read.row, read.syndrome) == (0, CHANNEL << 4 | BIN >> 6, ecc.DATA_COLUMNS[16 * LANE + 3])
    # the next used read is the update of the last shot, so the CE is seen before the close
    assert read.detect[0] < frames[0].close
    for frame, reference in zip(frames, clean_frames):
        assert frame.records == reference.records and frame.trailer == reference.trailer
        assert (frame.hist == reference.hist).all()
    assert run_check(single_accumulating) == 0


def test_cover_points_of_a_case(single_accumulating, tmp_path, capsys):
    target = str(tmp_path / "c")
    shutil.copytree(single_accumulating, target)
    path = os.path.join(target, "case.json")
    with open(path) as handle:
        text = handle.read()
    with open(path, "w") as handle:
        handle.write(text.replace('"cover": []', '"cover": ["ecc_ce", "ecc_ce_per_flip", "ecc_ue"]'))
    assert run_check(target) == 1
    out = capsys.readouterr().out
    assert "no uncorrectable row read" in out and "no corrected row read" not in out
    assert "single flips planted" not in out


def test_checker_fails_a_block_that_misses_the_ce(single_accumulating, tmp_path, capsys):
    def edit(lines):
        for index, line in enumerate(lines):
            cycle, addr, value, err = line.split()
            if int(addr, 16) in (rm.LF_ECC, rm.ECC_CE_COUNT, rm.ECC_STATUS):
                lines[index] = f"{cycle} {addr} {0:08x} {err}"
    target = fake_bench.mutate(single_accumulating, str(tmp_path / "c"), "reads.txt", edit)
    assert run_check(target) == 1
    out = capsys.readouterr().out
    assert "ECC_CE_COUNT 0, expected 1" in out and "ECC_STATUS 00000000, expected 00000001" in out


def test_single_flip_before_the_readout(tmp_path_factory, clean_frames):
    folder = planted(tmp_path_factory, "single_readout",
                     lambda case: case.flip_bin("sync", 1, MIDDLE, 1, CHANNEL, BIN, 70), late_shot=False)
    frames = frames_of(folder)
    assert [(f.ecc.ce, f.ecc.ue) for f in frames[:4]] == [(0, 0), (1, 0), (0, 0), (0, 0)]
    read = frames[1].ecc.reads[0]
    assert read.syndrome == 1 << 6 and read.detect[0] > frames[1].close
    assert run_check(folder) == 0


def test_flip_in_a_free_buffer_counts_for_the_next_frame_on_it(tmp_path_factory):
    folder = planted(tmp_path_factory, "single_free",
                     lambda case: case.flip_bin("trailer", 0, 10, 0, CHANNEL, BIN, 16 * LANE))
    frames = frames_of(folder)
    assert [(f.ecc.ce, f.ecc.ue) for f in frames[:4]] == [(0, 0), (0, 0), (1, 0), (0, 0)]
    assert frames[2].ecc.reads[0].detect[0] < frames[2].boundary + 64
    assert run_check(folder) == 0


# DOUBLE FLIPS AND ADDRESS FAULTS
@pytest.fixture(scope="module")
def double_accumulating(tmp_path_factory):
    return planted(tmp_path_factory, "double_accumulating",
                   lambda case: case.flip_bin("sync", 0, MIDDLE, 0, CHANNEL, BIN, 16 * LANE, 16 * LANE + 12))


def test_double_flip_in_an_accumulating_row(double_accumulating, clean_frames):
    frames = frames_of(double_accumulating)
    assert [(f.ecc.ce, f.ecc.ue) for f in frames[:4]] == [(0, 1), (0, 0), (0, 0), (0, 0)]
    frame, reference = frames[0], clean_frames[0]
    # the last shot adds its 30 counts to the count as read, 30 with bits 0 and 12 inverted
    assert frame.hist[CHANNEL][BIN] == (30 ^ 0x1001) + 30
    others = [(c, b) for c in range(64) for b in range(1024) if (c, b) != (CHANNEL, BIN)]
    assert all(frame.hist[c][b] == reference.hist[c][b] for c, b in others[:4096])
    assert frame.ue_mask == 1 << CHANNEL and frame.held == 1 << CHANNEL
    assert not any(e.channel == CHANNEL for e in frame.echoes)
    assert [r for r in reference.records if (r >> 44 & 63) != CHANNEL] == frame.records
    trailer = decode_trailer(frame.trailer)
    assert trailer["ecc_ue"] == 1 and trailer["point_count"] == len(frame.records)
    assert frames[1].records == clean_frames[1].records
    assert run_check(double_accumulating) == 0


def test_checker_fails_a_block_that_reports_a_flagged_channel(double_accumulating, clean, tmp_path, capsys):
    target = str(tmp_path / "c")
    shutil.copytree(double_accumulating, target)
    shutil.copy(os.path.join(clean, "obs", "records.txt"), os.path.join(target, "obs", "records.txt"))
    assert run_check(target) == 1
    assert "frame 0 beat" in capsys.readouterr().out


def test_lf_and_ld_registers_of_a_ue(tmp_path_factory):
    folder = planted(tmp_path_factory, "double_registers",
                     lambda case: case.flip_bin("sync", 2, MIDDLE, 0, CHANNEL, BIN, 16 * LANE, 64))
    replay = replay_of(folder)
    frame = replay.epochs[0].frames[2]
    assert frame.ecc.ue == 1 and frame.ue_mask == 1 << CHANNEL
    reads = {addr: data for _, addr, data, _ in replay.epochs[0].reads}
    # the hold set is that of frame 3, the last before the read
    assert reads[rm.LF_NUMBER] == 3 and reads[rm.LF_ECC] == 0
    assert reads[rm.ECC_UE_COUNT] == 1 and reads[rm.ECC_STATUS] == 2
    bank, row, _ = ecc.locate(CHANNEL, BIN)
    syndrome = ecc.DATA_COLUMNS[16 * LANE] ^ 1
    assert reads[rm.ECC_UE_CAPTURE] == 1 << 31 | syndrome << 16 | row << 5 | bank << 1
    assert run_check(folder) == 0


def test_double_flip_before_the_readout(tmp_path_factory):
    folder = planted(tmp_path_factory, "double_readout",
                     lambda case: case.flip_bin("sync", 0, MIDDLE, 0, CHANNEL, BIN, 16 * LANE + 15, 16 * LANE + 1),
                     late_shot=False)
    frame = frames_of(folder)[0]
    assert (frame.ecc.ce, frame.ecc.ue) == (0, 1)
    assert frame.hist[CHANNEL][BIN] == 30 ^ 0x8002
    assert run_check(folder) == 0


def test_a_dump_holds_the_counts_as_read(tmp_path_factory, tmp_path, capsys):
    # the last frame's dump stays in memory, and the first frame's LD set is read after it
    def plant(case):
        case.flip_bin("sync", 0, MIDDLE, 0, CHANNEL, BIN, 16 * LANE + 4, 16 * LANE + 5)
        case.flip_bin("sync", 4, MIDDLE, 0, CHANNEL, BIN, 16 * LANE + 4, 16 * LANE + 5)

    folder = planted(tmp_path_factory, "double_dump", plant, late_shot=False, dump=True)
    replay = replay_of(folder)
    frames = replay.epochs[0].frames
    assert len(frames) == 5 and [f.ecc.ue for f in frames] == [1, 0, 0, 0, 1]
    assert all(f.dump_written for f in frames)
    assert frames[0].hist[CHANNEL][BIN] == frames[4].hist[CHANNEL][BIN] == 30 ^ 0x30
    address = HIST_BASE + 2 * (CHANNEL * 1024 + BIN)
    memory = replay.obs.memory
    assert memory[address] | memory[address + 1] << 8 == 30 ^ 0x30
    reads = [(addr, data) for _, addr, data, _ in replay.epochs[0].reads]
    assert (rm.LD_UE_MASK_LO, 1 << CHANNEL) in reads and (rm.LF_UE_MASK_LO, 1 << CHANNEL) in reads
    assert (rm.LF_ECC, 1 << 16) in reads
    assert run_check(folder) == 0

    def edit(lines):
        for index, line in enumerate(lines):
            if int(line.split()[0], 16) == address:
                lines[index] = f"{address:08x} {30:02x}"
    assert run_check(fake_bench.mutate(folder, str(tmp_path / "c"), "mem.txt", edit)) == 1
    assert f"memory {address:08x}: seen 1e, expected 2e" in capsys.readouterr().out


def test_address_fault_reads_the_other_buffer(tmp_path_factory):
    # buffer 1 never holds counts on this row, so the read returns its zero code word
    folder = planted(tmp_path_factory, "fault_buffer",
                     lambda case: case.fault_bin("sync", 0, MIDDLE, 0, CHANNEL, BIN, 1, 0),
                     late_shot=False, odd_frames=False)
    frame = frames_of(folder)[0]
    assert (frame.ecc.ce, frame.ecc.ue) == (0, 1)
    _, bins = ecc.row_bins(*ecc.locate(CHANNEL, BIN)[:2])
    assert [frame.hist[CHANNEL][b] for b in bins] == [0, 0, 0, 0]
    assert frame.ecc.reads[0].syndrome == ecc.ADDR_COLUMNS[10]
    assert run_check(folder) == 0


def test_two_bit_row_fault(tmp_path_factory):
    folder = planted(tmp_path_factory, "fault_row",
                     lambda case: case.fault_bin("sync", 0, MIDDLE, 0, CHANNEL, BIN, 0, 0b101),
                     late_shot=True)
    frame = frames_of(folder)[0]
    assert (frame.ecc.ce, frame.ecc.ue) == (0, 1)
    # the update reads a row with no counts and adds the last shot to it
    assert frame.hist[CHANNEL][BIN] == 30
    assert frame.ecc.reads[0].syndrome == ecc.ADDR_COLUMNS[0] ^ ecc.ADDR_COLUMNS[2]
    assert run_check(folder) == 0


# INJECTION
def test_injection_fires_on_the_last_update_of_a_burst(tmp_path_factory):
    bank, row, lane = ecc.locate(CHANNEL, BIN)
    folder = planted(tmp_path_factory, "inject",
                     None, reads=lambda case: (case.arm_injection(bank, row, 16 * lane + 2),
                                               case.read(rm.ECC_INJECT)))
    replay = replay_of(folder)
    frames = replay.epochs[0].frames
    injection = replay.epochs[0].ecc_store.injections[0]
    assert injection.fire is not None and injection.fire[2] == 0
    assert [(f.ecc.ce, f.ecc.ue) for f in frames[:4]] == [(1, 0), (0, 0), (0, 0), (0, 0)]
    reads = [(addr, data) for _, addr, data, _ in replay.epochs[0].reads]
    assert (rm.ECC_INJECT, 1 << 31 | bank << 16 | row << 20 | 16 * lane + 2) in reads
    assert (rm.ECC_INJECT, bank << 16 | row << 20 | 16 * lane + 2) in reads
    assert (rm.ECC_STATUS, 5) in reads
    assert run_check(folder) == 0


def test_a_flip_inside_a_run_of_updates_is_overwritten(tmp_path_factory):
    # 600 events on one bin keep an update of the row in every lane cycle for 150 cycles
    folder = planted(tmp_path_factory, "overwritten",
                     lambda case: case.flip_bin("sync", 0, 80, 0, CHANNEL, BIN, 16 * LANE, 16 * LANE + 1),
                     burst=600)
    frames = frames_of(folder)
    assert [(f.ecc.ce, f.ecc.ue) for f in frames[:4]] == [(0, 0)] * 4
    assert frames[0].hist[CHANNEL][BIN] == 630
    assert run_check(folder) == 0


# TIMING THAT THE PORTS DO NOT SHOW
def test_a_flip_on_an_update_in_flight_is_refused(tmp_path_factory, capsys):
    folder = planted(tmp_path_factory, "in_flight",
                     lambda case: case.flip_bin("sync", 0, 6, 0, CHANNEL, BIN, 16 * LANE), ambiguous=True)
    assert run_check(folder) == 1
    assert "in flight" in capsys.readouterr().out


def test_a_flip_in_the_readout_window_is_refused(tmp_path_factory, capsys):
    folder = planted(tmp_path_factory, "in_readout",
                     lambda case: case.flip_bin("trailer", 0, 0, 0, CHANNEL, BIN, 16 * LANE), ambiguous=True)
    assert run_check(folder) == 1
    assert "lands in the readout" in capsys.readouterr().out


def test_a_missing_fault_log_fails(single_accumulating, tmp_path, capsys):
    target = str(tmp_path / "c")
    shutil.copytree(single_accumulating, target)
    os.remove(os.path.join(target, "obs", "faults.txt"))
    assert run_check(target) == 1
    assert "no obs/faults.txt" in capsys.readouterr().out


def test_a_late_fault_fails(single_accumulating, tmp_path, capsys):
    def edit(lines):
        cycle, rest = lines[0].split(" ", 1)
        lines[0] = f"{int(cycle) + 1} {rest}"
    assert run_check(fake_bench.mutate(single_accumulating, str(tmp_path / "c"), "faults.txt", edit)) == 1
    assert "applied at" in capsys.readouterr().out


# SPATIAL SPREAD
def test_spatial_spread_takes_neighbours_of_nonzero_weight():
    profile = replace(PROFILE, spatial=1, weight_centre=16, weight_edge=4, weight_corner=0)
    snapshot = Snapshot(cfg_id=1, profile=profile, zoom=False, profile_b=False, frame_number=0, dump=False,
                        taps=[1], centre=0, offsets=(0,) * 64, windows=(((0, 0), (0, 0)),) * 64, cols=8)
    present = filtered_channels(snapshot)
    spread = spread_flags(1 << 9, snapshot, present, channel_weights)
    assert spread == sum(1 << c for c in (9, 1, 8, 10, 17))
    corners = replace(profile, weight_corner=2)
    snapshot = replace(snapshot, profile=corners)
    assert spread_flags(1 << 9, snapshot, present, channel_weights) == sum(1 << c for c in (0, 1, 2, 8, 9, 10, 16,
                                                                                              17, 18))
    masked = replace(corners, channel_mask=((1 << 64) - 1) & ~(1 << 10))
    snapshot = replace(snapshot, profile=masked)
    assert spread_flags(1 << 9, snapshot, filtered_channels(snapshot), channel_weights) == \
        sum(1 << c for c in (0, 1, 2, 8, 9, 16, 17, 18))
    plain = replace(snapshot, profile=replace(masked, spatial=0))
    assert spread_flags(1 << 9, plain, filtered_channels(plain), channel_weights) == 1 << 9


# RESET
def test_reset_wipes_stored_flips_and_disarms(tmp_path_factory):
    folder = str(tmp_path_factory.mktemp("ecc") / "reset")
    quiet_bank, quiet_row, _ = ecc.locate(62, 0)
    case = CaseBuilder("reset", "ecc_store")
    close = PROFILE.spad_off + PROFILE.tdc_bound

    def configure():
        case.program_kernel(0, [1, 2, 1], 1)
        case.program_profile(PROFILE)
        case.commit(reason=0, cfg_id=1)
        for frame in range(6):
            for ordinal in range(PROFILE.shots):
                case.shot_events(frame, ordinal, 8, peak_events(8) if ordinal == 0 else [], close)

    case.startup()
    configure()
    case.enable()
    case.wait_frames(2)
    case.arm_injection(quiet_bank, quiet_row, 3)
    case.read(rm.ECC_INJECT)
    case.flip_bin("trailer", 1, 10, 0, 62, 0, 7)
    case.idle(100)
    case.reset(7)
    case.read(rm.ECC_INJECT, 0, 0xFFFFFFFF)
    case.read(rm.ECC_STATUS, 0, 0xFFFFFFFF)
    case.flip_bin("release", 0, 0, 1, 62, 0, 9)
    case.flip_bin("release", 0, 2000, 0, 62, 0, 11)
    case.idle(RELEASE_IDLE)
    configure()
    case.enable()
    case.wait_frames(3)
    case.read_last_frame()
    case.read_ecc()
    case.finish()
    case.write_out(folder)
    bench = fake_bench.run(folder)
    assert not bench.log.failures
    replay = replay_of(folder)
    assert len(replay.epochs) == 2
    assert all(f.ecc is None or not f.ecc.reads for f in replay.epochs[0].frames)
    assert not replay.epochs[0].ecc_store.injections[0].fire
    frames = replay.epochs[1].frames
    # only the flip after the init sweep is seen, by the first frame on buffer 0
    assert [(f.ecc.ce, f.ecc.ue) for f in frames[:3]] == [(1, 0), (0, 0), (0, 0)]
    assert frames[0].ecc.reads[0].syndrome == ecc.DATA_COLUMNS[11]
    reads = [(addr, data) for cycle, addr, data, _ in replay.obs.reads if cycle > replay.epochs[1].high]
    assert reads[0] == (rm.ECC_INJECT, 0)
    assert run_check(folder) == 0
