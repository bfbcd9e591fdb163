from dataclasses import replace

import numpy as np
import pytest

from lrp_model import process
from lrp_model import regmap as rm
from lrp_model.estimator import estimate_channel, fine_pileup_float
from lrp_model.gen import Scene, base_profile, seed_of
from lrp_model.ingress import accumulate
from lrp_model.process import (Snapshot, ambient_level, corrected_values, fine_pileup_correct, pre_window_share,
                               process_channel)

ZOOM_KERNEL = [1, 2, 3, 4, 5, 4, 3, 2, 1]


def zoom_snapshot(profile, windows, taps=ZOOM_KERNEL):
    return Snapshot(cfg_id=1, profile=profile, zoom=True, profile_b=False, frame_number=0, dump=False, taps=taps,
                    centre=len(taps) // 2, offsets=(0,) * 64, windows=windows)


def fine_profile(**fields):
    return base_profile(**{"zoom": 1, "manual": 1, "zoom_shift": 1, "kernel": 1, "nms_radius": 4,
                           "threshold_k": 96, "fine_pileup": 1, "fine_dead_time": 40, **fields})


# REGISTER FIELDS
def test_pileup_word_round_trip():
    profile = base_profile(pileup_enable=1, dead_time=16, fine_pileup=1, fine_dead_time=127)
    word = profile.words()[rm.PILEUP]
    assert word == 0x7F011001
    assert rm.Profile.from_words(profile.words()) == profile
    assert rm.PROFILE_MASKS[rm.PILEUP] == 0xFF01FF01


def test_release_settings_keep_the_reset_fields():
    word = base_profile(pileup_enable=1, dead_time=16).words()[rm.PILEUP]
    assert word >> 16 == 0


@pytest.mark.parametrize("fine_pileup,tau,reason", [
    (1, 0, rm.FINE_DEAD_TIME),
    (1, 128, rm.FINE_DEAD_TIME),
    (1, 255, rm.FINE_DEAD_TIME),
    (1, 1, rm.REASON_NONE),
    (1, 127, rm.REASON_NONE),
    (0, 0, rm.REASON_NONE),
    (0, 200, rm.REASON_NONE),
])
def test_fine_dead_time_refusal(fine_pileup, tau, reason):
    bank = rm.Bank(profile_a=base_profile(fine_pileup=fine_pileup, fine_dead_time=tau))
    bank.kernel_meta = ((3, 1),) * 4
    assert rm.validate(bank) == (reason, 0)


def test_fine_dead_time_is_the_last_code():
    bank = rm.Bank(profile_a=base_profile(fine_pileup=1, fine_dead_time=0, pileup_enable=1, dead_time=128))
    bank.kernel_meta = ((3, 1),) * 4
    assert rm.validate(bank) == (rm.DEAD_TIME, 0)
    bank = rm.Bank(mode=2, profile_a=base_profile(), profile_b=base_profile(fine_pileup=1, fine_dead_time=128))
    bank.kernel_meta = ((3, 1),) * 4
    assert rm.validate(bank) == (rm.FINE_DEAD_TIME, 1)


# PRE-WINDOW COUNTS
def run_events(profile, windows, events, start_time=10):
    """One attributed shot with events (channel, delay)."""
    shot = {"missed": False, "start_time": start_time,
            "events": [(0, channel, start_time + delay) for channel, delay in events]}
    return accumulate([shot], zoom_snapshot(profile, windows))


def test_pre_window_span_edges():
    profile = fine_profile(fine_dead_time=10, zoom_shift=1, gate_start=995, gate_end=8192)
    windows = (((1, 1000), (1, 5000)),) + (((0, 0), (0, 0)),) * 63
    # span [980, 1000): both ends and one tick outside each, whether gated or out of window
    counts = run_events(profile, windows, [(0, 979), (0, 980), (0, 999), (0, 1000), (0, 4980), (0, 4999),
                                           (0, 5000), (0, 990)])
    assert list(counts.pre_window[0]) == [3, 2]
    assert counts.gated == 3
    assert counts.out_of_window == 3
    assert counts.raw[0, 0] == 1 and counts.raw[0, 512] == 1


def test_pre_window_needs_enabled_channel_and_valid_window():
    profile = fine_profile(fine_dead_time=10, channel_mask=(1 << 64) - 2)
    windows = (((1, 1000), (0, 3000)), ((0, 1000), (0, 3000))) + (((1, 1000), (1, 3000)),) * 62
    counts = run_events(profile, windows, [(0, 990), (1, 990), (2, 2990), (2, 990)])
    assert counts.pre_window[:3].tolist() == [[0, 0], [0, 0], [1, 1]]


def test_overlapping_spans_count_twice():
    profile = fine_profile(fine_dead_time=100, zoom_shift=0)
    windows = (((1, 1000), (1, 1050)),) * 64
    counts = run_events(profile, windows, [(5, 990), (5, 1020)])
    # 990 lies before both windows, 1020 is in window 0 and before window 1
    assert counts.pre_window[5].tolist() == [1, 2]


def test_clipped_span_and_window_at_zero():
    profile = fine_profile(fine_dead_time=100, zoom_shift=1)
    windows = (((1, 0), (1, 150)),) * 64
    counts = run_events(profile, windows, [(3, 0), (3, 149), (3, 150)], start_time=20)
    # window 0 has no span, and window 1's span is clipped to [0, 150)
    assert counts.pre_window[3].tolist() == [0, 2]


def test_pre_window_saturates():
    profile = fine_profile(fine_dead_time=10)
    windows = (((1, 1000), (0, 0)),) * 64
    shots = [{"missed": False, "start_time": 0, "events": [(0, 7, 995)] * 40000} for _ in range(2)]
    counts = accumulate(shots, zoom_snapshot(profile, windows))
    assert counts.pre_window[7, 0] == 65535


def test_coarse_frame_has_no_pre_window_count():
    profile = base_profile(fine_pileup=1, fine_dead_time=10)
    snapshot = Snapshot(cfg_id=1, profile=profile, zoom=False, profile_b=False, frame_number=0, dump=False,
                        taps=[1], centre=0, offsets=(0,) * 64, windows=(((1, 1000), (1, 3000)),) * 64)
    counts = accumulate([{"missed": False, "start_time": 0, "events": [(0, 1, 995)]}], snapshot)
    assert not counts.pre_window.any()


# SECOND CORRECTION PASS
@pytest.mark.parametrize("zoom_shift", range(4))
def test_share_of_first_bin_is_the_count(zoom_shift):
    rng = np.random.default_rng(zoom_shift)
    for tau in (1, 2, 80, 127):
        for start in (1, 3, (tau << zoom_shift) // 2 + 1, tau << zoom_shift, 9000):
            for pre in [0, 1, 123, 65535] + [int(v) for v in rng.integers(0, 65536, size=8)]:
                profile = fine_profile(fine_dead_time=tau, zoom_shift=zoom_shift)
                share = pre_window_share(profile, start, pre)
                span = min(tau << zoom_shift, start)
                # the ceiling leaves less than s_w / 2^16 of a count over P_w
                assert 0 <= share[0] - (pre << 8) <= (span - 1) >> 8
                assert not share[tau:].any()
                assert np.all(np.diff(share[:tau]) <= 0)


def test_share_worked_example():
    # tau_f 80, zoom shift 0, span clipped to 50 ticks: Q = ceil(123 * 65536 / 50) = 161,219
    profile = fine_profile(fine_dead_time=80, zoom_shift=0)
    share = pre_window_share(profile, 50, 123)
    assert share[0] == share[30] == (161219 * 50) >> 8 == 123 << 8
    assert share[31] == (161219 * 49) >> 8 == 30858
    assert share[79] == 161219 >> 8 == 629  # 2.46 counts, where whole counts gave 2


def share_errors(profile, seed, trials=200):
    """Worst error of c[i] against the float pass, relative to the float value or one count, on
    returns of 25 to 40 shots in the first tau_f bins of each window."""
    rng = np.random.default_rng(seed_of(seed))
    tau = profile.fine_dead_time
    windows = ((1, 1000), (1, 1600))
    worst = 0.0
    for _ in range(trials):
        shots = int(rng.integers(25, 41))
        h = rng.poisson(0.03, size=1024)
        for low in (0, 512):
            spot = low + int(rng.integers(3, tau - 3))
            h[spot:spot + 2] += rng.binomial(shots, 0.2, size=2)
        pre = tuple(int(v) for v in rng.integers(0, 6, size=2))
        c, _ = fine_pileup_correct(h, shots, profile, windows, pre)
        reference = fine_pileup_float(h, shots, profile, windows, pre)
        worst = max(worst, float(np.max(np.abs(c / 256 - reference) / np.maximum(reference, 1.0))))
    return worst


def test_share_keeps_its_fraction_at_low_shot_counts(monkeypatch):
    profile = fine_profile(fine_dead_time=40, zoom_shift=0)
    assert share_errors(profile, "fine_share_fraction") < 0.005
    # the same scenes with the share floored to whole counts
    whole = process.pre_window_share
    monkeypatch.setattr(process, "pre_window_share", lambda *args: (whole(*args) >> 8) << 8)
    assert share_errors(profile, "fine_share_fraction") > 0.02


def test_share_leaves_bins_past_tau_f_as_whole_counts():
    rng = np.random.default_rng(seed_of("fine_share_whole_bins"))
    tau = 30
    profile = fine_profile(fine_dead_time=tau, zoom_shift=1)
    h = rng.poisson(2.0, size=1024)
    c, _ = fine_pileup_correct(h, 200, profile, ((1, 800), (1, 3000)), (17, 40))
    whole, _ = fine_pileup_correct(h, 200, profile, ((1, 800), (1, 3000)), (0, 0))
    for low in (0, 512):
        assert np.array_equal(c[low + tau:low + 512], whole[low + tau:low + 512])
        assert not np.array_equal(c[low:low + tau], whole[low:low + tau])


def test_window_at_zero_has_no_share():
    profile = fine_profile(fine_dead_time=20)
    assert not pre_window_share(profile, 0, 500).any()


def test_fine_pileup_clear_is_release_behaviour():
    rng = np.random.default_rng(seed_of("fine_pileup_clear"))
    h = rng.poisson(3, size=1024)
    windows = (((1, 1200), (1, 4000)),) * 64
    for profile in (fine_profile(fine_pileup=0, fine_dead_time=0, pileup_enable=1, dead_time=16),
                    fine_profile(fine_pileup=0, fine_dead_time=90)):
        c, clamped = corrected_values(0, h, zoom_snapshot(profile, windows), 21, (400, 400))
        assert np.array_equal(c, h << 8) and not clamped
    plain = process_channel(0, h, zoom_snapshot(fine_profile(fine_pileup=0), windows), 21, 300, False)
    counted = process_channel(0, h, zoom_snapshot(fine_profile(fine_pileup=0), windows), 21, 300, False, (900, 7))
    assert plain == counted


def test_coarse_channel_ignores_fine_fields():
    rng = np.random.default_rng(3)
    h = rng.poisson(2, size=1024)
    profile = base_profile(pileup_enable=1, dead_time=16)
    snapshot = Snapshot(cfg_id=1, profile=profile, zoom=False, profile_b=False, frame_number=0, dump=False,
                        taps=[1], centre=0, offsets=(0,) * 64, windows=None)
    fine = replace(snapshot, profile=replace(profile, fine_pileup=1, fine_dead_time=3))
    assert np.array_equal(corrected_values(0, h, snapshot, 400, (0, 0))[0],
                          corrected_values(0, h, fine, 400, (50, 50))[0])


def test_invalid_window_segment_is_zero():
    h = np.zeros(1024, dtype=np.int64)
    c, clamped = fine_pileup_correct(h, 400, fine_profile(), ((1, 2000), (0, 3000)), (30, 0))
    assert not c.any() and not clamped


def test_pre_window_count_above_shots_clamps():
    h = np.zeros(1024, dtype=np.int64)
    h[:10] = 2
    c, clamped = fine_pileup_correct(h, 4, fine_profile(fine_dead_time=20), ((1, 2000), (0, 0)), (9, 0))
    # W[i] is at least 4 over the first bins, so D' = 1 and E clamps at 1
    assert clamped and not c[:10].any()


# AMBIENT
def test_corrected_ambient_reduces_to_release_rule():
    windows = ((1, 2000), (0, 0))
    profile = fine_profile(zoom_shift=2, fine_dead_time=10, gate_start=0, gate_end=8192)
    c = np.zeros(1024, dtype=np.int64)
    # U = 6144 ticks, N = 600, S = 100, dead time 40 ticks: a = (600 * 100) << 18 / (614,400 - 24,000)
    assert ambient_level(c, profile, True, windows, 600, 100) == (60000 << 18) // 590400
    release = replace(profile, fine_pileup=0)
    assert ambient_level(c, release, True, windows, 600, 100) == (600 << 18) // 6144
    assert ambient_level(c, profile, True, windows, 600, 0) == 0
    # more counts than live time: the divisor stops at 1 and the level at its cap
    assert ambient_level(c, profile, True, windows, 20000, 100) == (1 << 34) - 1


@pytest.mark.parametrize("zoom_shift, gate, windows", [
    (0, (0, 32767), ((1, 0), (0, 0))),  # U = 32,255, the widest span with a window
    (1, (0, 20000), ((1, 2000), (1, 8000))),
    (0, (0, 16385), ((0, 0), (1, 20000))),  # window past the gate, U = 16,385
    (7, (100, 32767), ((1, 30000), (0, 0))),  # window past the gate end
])
def test_corrected_ambient_exact_for_wide_gates(zoom_shift, gate, windows):
    profile = fine_profile(zoom_shift=zoom_shift, fine_dead_time=127, gate_start=gate[0], gate_end=gate[1],
                           range_end=32767, bin_shift=5)
    covered = set()
    for valid, start in windows:
        if valid:
            covered.update(range(start, start + (512 << zoom_shift)))
    span = sum(1 for tick in range(*gate) if tick not in covered)
    delta = 127 << zoom_shift
    c = np.zeros(1024, dtype=np.int64)
    # S x U from below 2^30 to past 2^31, and N x Delta on both sides of S x U
    for shots in (1, 1000, 32769, 40000, 65535):
        for count in (0, 1, 255, shots * span // (2 * delta), shots * span // delta, (1 << 24) - 1):
            live = max(1, shots * span - count * delta)
            exact = min((1 << 34) - 1, (count * shots << (16 + zoom_shift)) // live)
            # the replay passes the count as a NumPy integer
            assert ambient_level(c, profile, True, windows, np.int64(count), shots) == exact


def test_block_minimum_uses_corrected_values():
    windows = ((1, 1000), (0, 0))
    profile = fine_profile(zoom_shift=1, gate_start=1000, gate_end=2100)
    c = np.full(1024, 256, dtype=np.int64)
    c[64:128] = 0
    assert ambient_level(c, profile, True, windows, 50, 100) == 0


# FLOAT ESTIMATOR
def test_float_estimator_follows_fixed_point():
    rng = np.random.default_rng(seed_of("fine_float_follows_fixed"))
    profile = fine_profile(fine_dead_time=30)
    windows = (((1, 1500), (1, 4000)),) * 64
    snapshot = zoom_snapshot(profile, windows)
    h = rng.poisson(1.0, size=1024)
    for spot in (200, 700):
        h[spot - 4:spot + 5] += rng.binomial(400, [0.02, 0.05, 0.1, 0.15, 0.2, 0.15, 0.1, 0.05, 0.02])
    fixed = process_channel(0, h, snapshot, 400, 3000, False, (60, 40))
    reference = estimate_channel(0, h, snapshot, 400, 3000, (60, 40))
    assert [e.bin for e in fixed] == [bin_index for bin_index, _, _ in reference]
    for echo, (_, distance, scale) in zip(fixed, reference):
        assert abs(echo.distance - distance) / scale < 1 / 64


# RANGE BIAS WITH AND WITHOUT THE PASS
BIAS_SHOTS = 400
BIAS_TAU = 40  # fine bins, 80 ticks at a zoom shift of 1
BIAS_AMBIENT = 1.0  # counts per fine bin per frame before the dead time
BIAS_PHOTONS = 2.0  # target photons per shot
BIAS_FRAMES = 4
BIAS_CHANNELS = 16


def simulated_frames():
    """Zoom frames with a SPAD that is dead for the fine dead time after each detection."""
    rng = np.random.default_rng(seed_of("fine_pileup_range_bias"))
    profile = fine_profile(shots=BIAS_SHOTS, fine_dead_time=BIAS_TAU)
    rate = BIAS_AMBIENT / ((1 << profile.zoom_shift) * BIAS_SHOTS)
    for _ in range(BIAS_FRAMES):
        windows = []
        targets = {}
        for channel in range(BIAS_CHANNELS):
            first = int(rng.integers(300, 3000))
            windows.append(((1, first), (1, first + 1024 + int(rng.integers(200, 3000)))))
            targets[channel] = [(start + float(rng.uniform(200, 800)), BIAS_PHOTONS) for _, start in windows[-1]]
        windows = tuple(windows) + (((0, 0), (0, 0)),) * (64 - BIAS_CHANNELS)
        scene = Scene(ambient=rate, targets=targets, channels=range(BIAS_CHANNELS),
                      dead_ticks=BIAS_TAU << profile.zoom_shift)
        shots = []
        for _ in range(profile.shots):
            start, events = scene.shot(rng, profile)
            shots.append({"missed": False, "start_time": start, "events": [(0, c, t) for c, t in events]})
        snapshot = zoom_snapshot(profile, windows)
        yield snapshot, accumulate(shots, snapshot), targets


def range_errors():
    """Per setting of FINE_PILEUP, the errors in ticks of the echoes nearest each target."""
    errors = {0: [], 1: []}
    for snapshot, counts, targets in simulated_frames():
        hist, _, saturated = counts.histogram()
        for fine in (0, 1):
            run = replace(snapshot, profile=replace(snapshot.profile, fine_pileup=fine))
            for channel in range(BIAS_CHANNELS):
                echoes = process_channel(channel, hist[channel], run, BIAS_SHOTS, int(counts.oow_channel[channel]),
                                         saturated[channel], tuple(int(v) for v in counts.pre_window[channel]))
                # a tick t stands for [t, t + 1), so the returns centre half a tick after their delay
                for delay, _ in targets[channel]:
                    nearest = min((e.distance / 64 - delay - 0.5 for e in echoes), key=abs, default=None)
                    if nearest is not None and abs(nearest) < 32:
                        errors[fine].append(nearest)
    return errors


def test_pass_removes_the_range_bias(capsys):
    errors = range_errors()
    targets = BIAS_FRAMES * BIAS_CHANNELS * 2
    without, with_pass = (float(np.mean(errors[fine])) for fine in (0, 1))
    with capsys.disabled():
        print(f"\nfine range bias over {targets} targets, S {BIAS_SHOTS}, tau_f {BIAS_TAU}, "
              f"ambient {BIAS_AMBIENT} per fine bin, {BIAS_PHOTONS} photons per shot: "
              f"without the pass {without:+.3f} ticks ({len(errors[0])} found), "
              f"with the pass {with_pass:+.3f} ticks ({len(errors[1])} found)")
    assert len(errors[0]) == len(errors[1]) == targets
    # the first photon of a strong return wins, so the uncorrected peak comes early by ticks
    assert without < -2.0
    assert abs(with_pass) < 0.2 * abs(without)
    assert abs(with_pass) < 0.5


# CHECKER TARGETS
def test_held_boundary_target_fails_on_a_hold():
    from types import SimpleNamespace

    from lrp_model import check
    frames = [SimpleNamespace(boundary=1000 + 17000 * n, next_boundary=1000 + 17000 * (n + 1), observed=None)
              for n in range(3)]
    replay = SimpleNamespace(epochs=[SimpleNamespace(frames=frames)])
    log = check.Log("held")
    assert "TARGET held_boundaries 0 0 ok" in check.measure_targets(replay, None, log, {"targets": ["no_hold"]})
    frames[2].boundary += 1
    log = check.Log("held")
    assert "TARGET held_boundaries 1 0 MISS" in check.measure_targets(replay, None, log, {"targets": ["no_hold"]})
    assert log.failures


@pytest.fixture(scope="module")
def latency_replay(tmp_path_factory):
    import os

    import fake_bench
    from lrp_model import gen
    from lrp_model.casefiles import Observations, load_case_json, parse_apb_writes, parse_shots
    from lrp_model.check import Log
    from lrp_model.replay import Replay
    folder = str(tmp_path_factory.mktemp("cases") / "fine_latency")
    gen.generate("fine_latency", folder)
    fake_bench.run(folder)
    case = load_case_json(folder)
    replay = Replay(Observations(folder), parse_shots(os.path.join(folder, "shots.txt")), case, Log("x"),
                    parse_apb_writes(os.path.join(folder, "apb.txt"))).run()
    for epoch in replay.epochs:
        for frame, beats in zip(epoch.frames, epoch.observed_frames):
            frame.observed = beats
    frames = [f for e in replay.epochs for f in e.frames if f.observed]
    return frames, replay.epochs[0].frames[0].snapshot.windows


def test_false_echo_count_sees_points_off_every_return(latency_replay):
    from lrp_model import check
    frames, windows = latency_replay
    returns = {str(channel): [start + 200 + 250 * n for _, start in windows[channel] for n in range(3)]
               for channel in range(64)}
    case = {"zoom_targets": returns}
    _, before = check.count_false_echoes(frames, case)

    def near(echo):
        return any(abs(echo.distance / 64 - delay) <= check.FALSE_ECHO_TICKS for delay in returns[str(echo.channel)])

    # every point of a channel whose returns are unknown counts as false
    quiet = next(channel for channel in range(64)
                 if all(near(e) for f in frames for e in f.echoes if e.channel == channel))
    points = sum(1 for f in frames for e in f.echoes if e.channel == quiet)
    del returns[str(quiet)]
    lines, after = check.count_false_echoes(frames, case)
    assert len(frames) >= 3 and points >= 3 * len(frames)
    assert after == before + points
    assert any(line.startswith("INFO false_echoes all_frames") for line in lines)
