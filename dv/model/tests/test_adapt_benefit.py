import numpy as np
import pytest

from lrp_model import regmap as rm
from lrp_model.adapt import AdaptState, frame_shifts, gate_mask, shift_counts, stage
from lrp_model.gen import base_profile
from lrp_model.ingress import FrameCounts
from lrp_model.process import NUM_BINS, NUM_CHANNELS, Snapshot, process_frame

SHOTS = 512
FRAMES = 24
SETTLED = 12  # frames at the end that must run with every shift settled
TICKS_PER_BIN = 8
NEAR = range(0, 8)
STEADY = {8: 0.5, 16: 2.0, 24: 8.0, 32: 30.0}  # first channel of each group of eight -> photons per shot
DARK = range(40, 64)
STRAY_PER_FRAME = 3.0  # counts in a dark channel per frame, whatever its shots


def profile(adapt):
    return base_profile(shots=SHOTS, adapt=adapt, shift_max=5, conf_high=80, int_low=300, int_high=4000)


def return_rates():
    """Expected counts per bin and selected shot of every channel, and the dark channels' stray level."""
    bins = np.arange(NUM_BINS)
    rates = np.zeros((NUM_CHANNELS, NUM_BINS))

    def target(delay, photons, sigma=4.0):
        centres = (bins + 0.5) * TICKS_PER_BIN
        shape = np.exp(-0.5 * ((centres - delay) / sigma) ** 2)
        return photons * shape / shape.sum()

    for channel in NEAR:
        rates[channel] = 0.002 * TICKS_PER_BIN + target(600 + 40 * channel, 600.0)
    for first, photons in STEADY.items():
        for channel in range(first, first + 8):
            rates[channel] = 0.002 * TICKS_PER_BIN + target(1500 + 100 * channel, photons)
    return rates


def run(adapt, rng, frames=FRAMES):
    """Frames of one scene under one ADAPT setting; returns per frame the shifts, saturated channels and
    SPAD gate-on shot-channels."""
    prof = profile(adapt)
    bank = rm.Bank(profile_a=prof, cfg_id=1)
    rates = return_rates()
    state = AdaptState()
    counts = shift_counts(range(SHOTS))
    staged = []
    history = []
    for number in range(frames):
        state.boundary(bank, staged[number - 2] if number >= 2 else None)
        shifts = frame_shifts(bank, prof, state.tables[0])
        snapshot = Snapshot(cfg_id=1, profile=prof, zoom=False, profile_b=False, frame_number=number, dump=False,
                            taps=[1, 2, 1], centre=1, offsets=(0,) * 64, windows=(((0, 0), (0, 0)),) * 64,
                            shifts=shifts)
        own = np.array([counts[s] for s in shifts], dtype=np.float64)
        frame = FrameCounts()
        frame.raw = rng.poisson(rates * own[:, None]).astype(np.int64)
        for channel in DARK:
            strays = rng.integers(0, NUM_BINS, size=rng.poisson(STRAY_PER_FRAME))
            np.add.at(frame.raw[channel], strays, 1)
        hist, _, saturated = frame.histogram()
        echoes = process_frame(hist, snapshot, counts, np.zeros(64, dtype=np.int64), saturated)
        staged.append(stage(1, prof, False, shifts, counts, echoes, saturated))
        gates = sum(bin(gate_mask(prof.channel_mask, shifts, n)).count("1") for n in range(SHOTS))
        history.append({"shifts": shifts, "saturated": int(np.sum(saturated)), "gates": gates, "echoes": echoes})
    return history


@pytest.fixture(scope="module")
def runs():
    return run(rm.ADAPT_OFF, np.random.default_rng(1301)), run(rm.ADAPT_AUTO, np.random.default_rng(1301))


def test_auto_saves_gates_and_ends_saturation(runs, figure):
    plain, auto = runs

    def mean(history, key, frames=slice(None)):
        return float(np.mean([row[key] for row in history[frames]]))

    figure(f"adapt benefit, {FRAMES} frames of {SHOTS} shots, 8 near, 32 steady and 24 dark channels: saturated "
           f"channels per frame {mean(plain, 'saturated'):.2f} with ADAPT OFF, {mean(auto, 'saturated'):.2f} "
           f"with AUTO ({mean(auto, 'saturated', slice(-SETTLED, None)):.2f} over the last {SETTLED}); "
           f"gate-on shot-channels per frame {mean(plain, 'gates'):.0f} with ADAPT OFF, {mean(auto, 'gates'):.0f} "
           f"with AUTO ({mean(auto, 'gates', slice(-SETTLED, None)):.0f} over the last {SETTLED})")
    assert mean(plain, "saturated") == len(NEAR)
    assert mean(auto, "saturated") < mean(plain, "saturated")
    assert mean(auto, "saturated", slice(-SETTLED, None)) == 0
    assert mean(auto, "gates") < mean(plain, "gates")
    assert mean(plain, "gates") == SHOTS * NUM_CHANNELS


def test_auto_settles_without_oscillation(runs):
    _, auto = runs
    shifts = np.array([row["shifts"] for row in auto])
    steps = np.diff(shifts, axis=0)
    for channel in range(NUM_CHANNELS):
        moves = steps[:, channel][steps[:, channel] != 0]
        assert np.all(moves > 0) or np.all(moves < 0), f"channel {channel} moved both ways: {shifts[:, channel]}"
    assert not steps[-SETTLED:].any()
    final = shifts[-1]
    assert all(final[c] == 5 for c in NEAR)
    assert [int(final[first]) for first in STEADY] == [0, 0, 1, 3]


def test_dark_channels_never_rise(runs):
    _, auto = runs
    shifts = np.array([row["shifts"] for row in auto])
    assert not shifts[:, DARK.start:].any()
    # their stray counts make weak echoes, at zero ambient with confidence 255
    strays = [e for row in auto for e in row["echoes"] if e.channel in DARK]
    assert any(e.confidence == 255 for e in strays)
    assert all(e.raw_intensity < profile(rm.ADAPT_AUTO).int_low for e in strays)


def test_scaled_intensity_follows_the_full_shot_count(runs):
    plain, auto = runs
    for first, photons in STEADY.items():
        expected = [e.intensity for e in plain[-1]["echoes"] if e.channel == first and e.rank == 0]
        scaled = [e.intensity for e in auto[-1]["echoes"] if e.channel == first and e.rank == 0]
        assert expected and scaled
        assert abs(scaled[0] - expected[0]) < 0.25 * expected[0]
