import os
import shutil

import pytest

import fake_bench
from lrp_model import check, gen, regmap as rm
from lrp_model.gen import Scene, base_profile
from lrp_model.records import decode_trailer

HIST_BASE = 0x10000000
POINTS_BASE = 0x20000000
FRAMES = 5
ROTATION = ([(0, 1, 1024), (0, 1024, 66)], [(1, 0, 0, 67584, 4)])
SHORT = ([(0, 1, 8), (0, 8, 8)], [])


def build(case, pattern, levels):
    profile = base_profile(dump_interval=1, adapt=rm.ADAPT_MANUAL, shift_max=2, shots=64)
    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_shots([c % 3 for c in range(64)])
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    case.load_descriptors(0, *pattern, packed=True)
    case.idle(16)
    case.read(rm.DESC_COUNT, len(pattern[0]) | len(pattern[1]) << 4 | 1 << 8, 0xFFFFFFFF)
    case.read(rm.DMA_STATUS, 0x10, 0x710)
    case.read(rm.LD_INFO, 0, 0xFFFFFFFF)
    case.write(rm.DMA_CTRL, 3)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()
    for frame, level in enumerate(levels):
        case.scene([frame], profile, Scene(ambient=level, targets={c: [(900 + 50 * c, 2.0)] for c in range(64)}))
    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        case.read_last_frame()
        case.read_last_dump()
        case.read(rm.DMA_STATUS)
        case.read(rm.IRQ_STATUS)
        case.write(rm.DMA_STATUS, 1 << 17)
        case.write(rm.IRQ_STATUS, 1 << 10)
    case.finish()


def make_case(folder, pattern, levels):
    case = gen.CaseBuilder(os.path.basename(folder), "packed_model_checker")
    build(case, pattern, levels)
    case.write_out(folder)
    return fake_bench.run(folder)


LEVELS = [0.0003, 0.002, 0.0, 0.001, 0.0003, 0.0015, 0.0, 0.0]


@pytest.fixture(scope="module")
def rotation_case(tmp_path_factory):
    folder = str(tmp_path_factory.mktemp("packed") / "packed_rotation_model")
    make_case(folder, ROTATION, LEVELS)
    return folder


@pytest.fixture(scope="module")
def cut_case(tmp_path_factory):
    folder = str(tmp_path_factory.mktemp("packed") / "packed_cut_model")
    make_case(folder, SHORT, LEVELS)
    return folder


def run_check(folder):
    return check.main(["check", folder])


def read_values(folder, addr):
    with open(os.path.join(folder, "obs", "reads.txt")) as handle:
        return [int(f[2], 16) for f in (line.split() for line in handle) if int(f[1], 16) == addr]


def test_packed_rotation_passes(rotation_case, capsys):
    assert run_check(rotation_case) == 0
    out = capsys.readouterr().out
    assert "PASS" in out
    lengths = read_values(rotation_case, rm.LD_LENGTH)
    info = read_values(rotation_case, rm.LD_INFO)
    assert all(197 <= v <= 8389 for v in lengths[-FRAMES:]) and len(set(lengths)) > 1
    assert all(v >> 8 & 1 and v >> 11 & 1 and not v >> 9 & 1 for v in info[-FRAMES:])
    assert read_values(rotation_case, rm.DMA_STATUS)[-1] >> 17 & 1 == 0
    assert any(read_values(rotation_case, rm.LF_SHIFTS + 4 * j)[-1] for j in range(8))


def test_cut_case_passes_and_flags(cut_case):
    assert run_check(cut_case) == 0
    with open(os.path.join(cut_case, "obs", "records.txt")) as handle:
        trailers = [decode_trailer(int(line.split()[1], 16)) for line in handle if line.split()[-1] == "L"]
    assert trailers and all(t["dump_cut"] for t in trailers)
    assert all(v >> 17 & 1 for v in read_values(cut_case, rm.DMA_STATUS)[-FRAMES:])
    assert all(v >> 10 & 1 for v in read_values(cut_case, rm.IRQ_STATUS)[-FRAMES:])
    assert all(v >> 9 & 1 for v in read_values(cut_case, rm.LD_INFO)[-FRAMES:])


def test_flipped_bus_bit_fails(rotation_case, tmp_path):
    def edit(lines):
        index = next(i for i, line in enumerate(lines) if line.startswith("AW") and line.split()[2] == f"{HIST_BASE:08x}")
        fields = lines[index + 3].split()
        fields[2] = f"{int(fields[2], 16) ^ 1 << 77:032x}"
        lines[index + 3] = " ".join(fields)
    assert run_check(fake_bench.mutate(rotation_case, str(tmp_path / "c"), "axi.txt", edit)) == 1


def test_missing_bus_beat_fails(rotation_case, tmp_path):
    def edit(lines):
        index = [i for i, line in enumerate(lines) if line.startswith("AW")][5]
        lines[index + 2] = lines[index + 1]
    assert run_check(fake_bench.mutate(rotation_case, str(tmp_path / "c"), "axi.txt", edit)) == 1


def test_flipped_memory_byte_fails(rotation_case, tmp_path):
    def edit(lines):
        address, value = lines[100].split()
        lines[100] = f"{address} {int(value, 16) ^ 4:02x}"
    assert run_check(fake_bench.mutate(rotation_case, str(tmp_path / "c"), "mem.txt", edit)) == 1


def test_cleared_cut_flag_fails(cut_case, tmp_path):
    def edit(lines):
        index = next(i for i, line in enumerate(lines) if line.endswith(" L"))
        cycle, word, last = lines[index].split()
        lines[index] = f"{cycle} {int(word, 16) & ~(1 << 55):016x} {last}"
    assert run_check(fake_bench.mutate(cut_case, str(tmp_path / "c"), "records.txt", edit)) == 1


@pytest.mark.parametrize("register", [rm.LD_LENGTH, rm.LD_INFO, rm.LF_SHIFTS + 4, rm.LD_SHIFTS + 28])
def test_wrong_register_read_fails(rotation_case, tmp_path, register):
    def edit(lines):
        index = max(i for i, line in enumerate(lines) if int(line.split()[1], 16) == register)
        cycle, addr, value, err = lines[index].split()
        lines[index] = f"{cycle} {addr} {int(value, 16) ^ 0x100:08x} {err}"
    assert run_check(fake_bench.mutate(rotation_case, str(tmp_path / "c"), "reads.txt", edit)) == 1


def test_missing_bus_log_fails(rotation_case, tmp_path):
    target = str(tmp_path / "c")
    shutil.copytree(rotation_case, target)
    open(os.path.join(target, "obs", "axi.txt"), "w").close()
    assert run_check(target) == 1
