import dataclasses
import os
import shutil

import pytest

import fake_bench
from lrp_model import check, gen, zoom


@pytest.fixture(scope="module")
def ideal_case(tmp_path_factory):
    folder = str(tmp_path_factory.mktemp("cases") / "coarse_basic")
    gen.generate("coarse_basic", folder)
    fake_bench.run(folder)
    return folder


def run_check(folder):
    return check.main(["check", folder])


def test_ideal_observations_pass(ideal_case):
    assert run_check(ideal_case) == 0


def test_flipped_record_bit_fails(ideal_case, tmp_path):
    def edit(lines):
        cycle, word = lines[3].split()[:2]
        lines[3] = f"{cycle} {int(word, 16) ^ (1 << 20):016x}"
    assert run_check(fake_bench.mutate(ideal_case, str(tmp_path / "c"), "records.txt", edit)) == 1


def test_missing_trigger_fails(ideal_case, tmp_path):
    assert run_check(fake_bench.mutate(ideal_case, str(tmp_path / "c"), "trig.txt", lambda lines: lines.pop(40))) == 1


def test_late_boundary_fails(ideal_case, tmp_path):
    def edit(lines):
        lines[2] = str(int(lines[2]) + 1)
    assert run_check(fake_bench.mutate(ideal_case, str(tmp_path / "c"), "sync.txt", edit)) == 1


def test_missing_writes_log_fails(ideal_case, tmp_path):
    target = str(tmp_path / "c")
    shutil.copytree(ideal_case, target)
    os.remove(os.path.join(target, "obs", "writes.txt"))
    assert run_check(target) == 1


@pytest.fixture(scope="module")
def offsets_case(tmp_path_factory):
    folder = str(tmp_path_factory.mktemp("cases") / "zoom_offsets")
    gen.generate("zoom_offsets", folder)
    fake_bench.run(folder)
    return folder


def test_zoom_offsets_hold_their_windows(offsets_case):
    assert run_check(offsets_case) == 0


def test_tracks_moved_by_the_offset_lose_their_windows(offsets_case, monkeypatch, capsys):
    # the earlier rule centred a track on the reported distance, zero offset included
    def shifted(echo):
        return min(max(echo.distance >> 6, 0), 16383)

    original = zoom.Tracks.apply

    def apply(self, snapshot, echoes, windowed, held=0):
        moved = [dataclasses.replace(echo, track=shifted(echo)) for echo in echoes]
        original(self, snapshot, moved, windowed, held)

    monkeypatch.setattr(zoom.Tracks, "apply", apply)
    assert run_check(offsets_case) == 1
    assert "no window holds the return" in capsys.readouterr().out


def test_a_named_mode_without_peaks_misses():
    log = check.Log("empty")
    lines = check.measure_range([], log, {"range_modes": ["zoom"]})
    assert "TARGET zoom_peaks_measured 0 2000 MISS" in lines
    assert any(line.startswith("TARGET zoom_range_error_p99.9_bins nan") and line.endswith("MISS") for line in lines)
    assert len(log.failures) == 3


def test_channel_modes_follow_binning_and_label():
    from lrp_model.gen import base_profile
    from lrp_model.process import Snapshot
    windows = (((1, 100), (0, 0)),) + (((0, 0), (0, 0)),) * 63
    profile = base_profile(pileup_enable=1, dead_time=4, centroid=1, zoom=1, manual=1)
    snapshot = Snapshot(cfg_id=1, profile=profile, zoom=True, profile_b=False, frame_number=3, dump=False,
                        taps=[1], centre=0, offsets=(0,) * 64, windows=windows)
    frame = type("Frame", (), {"profile": profile, "snapshot": snapshot, "number": 3})()
    labels = {"3": "ambient_0.01"}
    assert check.channel_modes(frame, 0, labels) == ["plain_centroid", "zoom", "ambient_0.01", "ambient_0.01_zoom"]
    assert check.channel_modes(frame, 1, labels) == ["pileup_centroid", "coarse", "ambient_0.01",
                                                     "ambient_0.01_coarse"]
    assert check.channel_modes(frame, 1, {}) == ["pileup_centroid", "coarse"]


def frames_done_read_at(ideal_case, tmp_path, offset):
    """The ideal case with one FRAMES_DONE read moved to `offset` cycles after the trailer it counts."""
    with open(os.path.join(ideal_case, "obs", "records.txt")) as handle:
        trailers = [int(line.split()[0]) for line in handle if line.rstrip().endswith("L")]

    def edit(lines):
        for index, line in enumerate(lines):
            cycle, addr, data, err = line.split()
            if addr == "104" and int(data, 16) >= 1:
                lines[index] = f"{trailers[int(data, 16) - 1] + offset} {addr} {data} {err}"
                return
        raise AssertionError("no FRAMES_DONE read of a completed frame")
    return fake_bench.mutate(ideal_case, str(tmp_path / f"c{offset}"), "reads.txt", edit)


def test_frames_done_is_judged_at_its_first_read(ideal_case, tmp_path):
    # completion cycle A + 3 is setup A + 2, the first read that counts the frame
    assert run_check(frames_done_read_at(ideal_case, tmp_path, 3)) == 0
    assert run_check(frames_done_read_at(ideal_case, tmp_path, 2)) == 1
