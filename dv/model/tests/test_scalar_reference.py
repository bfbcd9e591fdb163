import math
from dataclasses import replace
from fractions import Fraction

import numpy as np
import pytest

from lrp_model.fixed import round_half_away
from lrp_model.gen import base_profile
from lrp_model.process import Snapshot, out_of_window_span, process_channel


# SPEC FORMULAS ONE BIN AT A TIME
TABLE = [math.floor(2 ** 20 * math.log2(1 + k / 512) + 0.5) for k in range(513)]


def log2_scalar(x):
    e = x.bit_length() - 1
    f = math.floor(Fraction(x) * Fraction(2) ** (15 - e)) % (1 << 15)
    k, r = f >> 6, f % 64
    return e * 2 ** 20 + TABLE[k] + (((TABLE[k + 1] - TABLE[k]) * r) >> 6)


def coates_scalar(shots, w, count):
    """(c, clamped) of one bin from its window sum, which has 8 fraction bits."""
    d = max((shots << 8) - w, 256)
    e = d - (count << 8)
    clamped = e < 256
    e = max(e, 256)
    return min((1 << 26) - 1, (shots * (log2_scalar(d) - log2_scalar(e)) * 45426 + (1 << 27)) >> 28), clamped


def fine_share_scalar(profile, start, pre, i):
    tau = profile.fine_dead_time
    span = min(tau << profile.zoom_shift, start)
    if span == 0 or i >= tau:
        return 0
    q = (pre * 65536 + span - 1) // span
    return (q * min((tau - i) << profile.zoom_shift, span)) >> 8


def reference_channel(h, profile, taps, centre, shots, offset, windows, out_of_window, pre_window=(0, 0)):
    h = [int(v) for v in h]
    windowed = any(valid for valid, _ in windows)
    segments = [(0, 512), (512, 1024)] if windowed else [(0, 1024)]
    clamped = False
    if profile.pileup_enable and not windowed:
        c = []
        for i in range(1024):
            low = 0 if profile.dead_time == 0 else max(0, i - profile.dead_time)
            value, flag = coates_scalar(shots, sum(h[low:i]) << 8, h[i])
            c.append(value)
            clamped = clamped or flag
    elif profile.fine_pileup and windowed:
        c = []
        tau = profile.fine_dead_time
        for i in range(1024):
            w, j = divmod(i, 512)
            valid, start = windows[w]
            share = fine_share_scalar(profile, start, pre_window[w], j) if valid else 0
            value, flag = coates_scalar(shots, share + (sum(h[512 * w + max(0, j - tau):i]) << 8), h[i])
            c.append(value)
            clamped = clamped or flag
    else:
        c = [v << 8 for v in h]
    if not windowed:
        a = (sum(c[profile.ambient_start:profile.ambient_start + profile.ambient_length]) << 8) // profile.ambient_length
    else:
        span = 512 << profile.zoom_shift
        u = sum(1 for t in range(profile.gate_start, profile.gate_end)
                if not any(valid and start <= t < start + span for valid, start in windows))
        if u >= 256 and profile.fine_pileup:
            live = max(1, shots * u - out_of_window * (profile.fine_dead_time << profile.zoom_shift))
            a = min((1 << 34) - 1, ((out_of_window * shots) << (16 + profile.zoom_shift)) // live)
        elif u >= 256:
            a = min((1 << 34) - 1, (out_of_window << (16 + profile.zoom_shift)) // u)
        else:
            a = min(sum(c[low:low + 64]) << 2 for w, (valid, _) in enumerate(windows) if valid
                    for low in range(512 * w, 512 * w + 512, 64))
    y = [0] * 1024
    for low, high in segments:
        for i in range(low, high):
            total = sum(taps[j] * c[i - j] for j in range(len(taps)) if i - j >= low)
            y[i] = max(-(1 << 39), min((1 << 39) - 1, total))
    b = a * sum(taps)
    sigma = math.isqrt((a * sum(t * t for t in taps)) << 16)
    limit = b + ((profile.threshold_k * sigma) >> 4)
    bc = max(-(1 << 39), min((1 << 39) - 1, b >> 8))
    found = []
    r = profile.nms_radius
    for low, high in segments:
        for i in range(low + 1, high - 1):
            left = all(y[i] > y[j] for j in range(max(low, i - r), i))
            right = all(y[i] >= y[j] for j in range(i + 1, min(high, i + r + 1)))
            if left and right:
                found.append(i)
    found.sort(key=lambda i: (-y[i], i))
    echoes = []
    for i in found:
        if len(echoes) == 4 or y[i] * 256 <= limit:
            break
        low, high = next(s for s in segments if s[0] <= i < s[1])
        n = [y[j] if low <= j < high else bc for j in range(i - 2, i + 3)]
        if profile.centroid:
            wts = [max(v - bc, 0) for v in n]
            wts[0] = min(wts[0], wts[2])
            wts[4] = min(wts[4], wts[2])
            r, f = n[2] - n[1], n[2] - n[3]
            while r >= 1 << 15 or f >= 1 << 15:
                r, f = r // 2, f // 2
            while wts[2] >= 1 << 16:
                wts = [w // 2 for w in wts]
            d = r + f
            u = [f * wts[0], d * wts[1], d * wts[2], d * wts[3], r * wts[4]]
            delta = round_half_away(Fraction(64 * sum(j * w for j, w in zip(range(-2, 3), u)), sum(u)))
        else:
            delta = round_half_away(Fraction(32 * (n[3] - n[1]), 2 * n[2] - n[1] - n[3]))
        p = i - centre
        if windowed:
            w = 1 if i >= 512 else 0
            raw = windows[w][1] * 64 + (((p - 512 * w) * 64 + delta + 32) << profile.zoom_shift)
        else:
            raw = ((p * 64) + delta + 32) << profile.bin_shift
        distance = min(max(raw + offset, 0), (1 << 20) - 1)
        track = min(max(math.floor(Fraction(raw, 64)), 0), 16383)
        height = y[i] - bc
        confidence = 255 if sigma == 0 else min(255, math.floor(Fraction(height * 2048, sigma)))
        echoes.append((i, delta, distance, track, min(65535, max(0, height) // 256), confidence, clamped))
    return echoes


@pytest.mark.parametrize("seed", range(12))
def test_vectorized_chain_matches_scalar_formulas(seed):
    rng = np.random.default_rng(seed)
    profile = base_profile(threshold_k=int(rng.integers(0, 120)), nms_radius=int(rng.integers(1, 5)),
                           centroid=int(rng.integers(0, 2)), pileup_enable=int(rng.integers(0, 2)),
                           dead_time=int(rng.integers(0, 40)), ambient_start=int(rng.integers(0, 900)),
                           ambient_length=int(rng.integers(1, 124)))
    taps = [int(t) for t in rng.integers(-20, 40, size=int(rng.integers(1, 17)))]
    taps[len(taps) // 2] = 60  # one dominant positive tap, so peaks stay peaks
    centre = int(rng.integers(0, len(taps)))
    shots = int(rng.integers(40, 3000))
    h = rng.poisson(rng.uniform(0.1, 4), size=1024)
    for _ in range(3):
        spot = int(rng.integers(2, 1020))
        h[spot - 1:spot + 2] += rng.integers(20, 400, size=3)
    windows = ((0, 0), (0, 0))
    if seed % 3 == 2:
        profile = replace(profile, zoom_shift=1)
        windows = ((1, 100), (int(rng.integers(0, 2)), 3000))
    if seed % 6 == 5:
        # windows covering almost the whole gate use the block minimum instead
        profile = replace(profile, gate_start=100, gate_end=2200)
    offset = (-7, 300 * 64, -300 * 64, 32767, -32768)[seed % 5]
    snapshot = Snapshot(cfg_id=1, profile=profile, zoom=seed % 3 == 2, profile_b=False, frame_number=0,
                        dump=False, taps=taps, centre=centre, offsets=(offset,) * 64, windows=(windows,) * 64)
    out_of_window = int(rng.integers(0, 3000))
    echoes = process_channel(0, h, snapshot, shots, out_of_window, False)
    expected = reference_channel(h, snapshot.profile, taps, centre, shots, offset, windows, out_of_window)
    assert expected, "the random histogram gave no echo, so the comparison would be empty"
    seen = [(e.bin, e.delta, e.distance, e.track, e.intensity, e.confidence, e.clamped) for e in echoes]
    assert seen == expected


@pytest.mark.parametrize("seed", range(16))
def test_fine_pass_matches_scalar_formulas(seed):
    rng = np.random.default_rng(1000 + seed)
    zoom_shift = int(rng.integers(0, 4))
    tau = int((1, 127, 40, 8)[seed % 4])
    profile = base_profile(zoom=1, manual=1, zoom_shift=zoom_shift, fine_pileup=1, fine_dead_time=tau,
                           pileup_enable=int(rng.integers(0, 2)), dead_time=int(rng.integers(0, 128)),
                           threshold_k=int(rng.integers(0, 120)), nms_radius=int(rng.integers(1, 5)),
                           centroid=int(rng.integers(0, 2)))
    span = 512 << zoom_shift
    # window at delay 0, inside the dead time, far out, and invalid in turn
    inside = int(rng.integers(1, tau << zoom_shift)) if tau > 1 else 1
    first = (0, inside, int(rng.integers(1000, 3000)), 500)[seed // 4]
    # abutting, or overlapping by 312 bins
    overlap = int(rng.integers(0, 2)) * 312 << zoom_shift
    windows = ((1, first), (int(seed % 3 != 2), first + span - overlap))
    if seed % 5 == 4:
        profile = replace(profile, gate_start=first, gate_end=min(first + 2 * span + 100, 16383))
    shots = int((1, 3, 40, 400, 2000)[seed % 5])
    # mostly below one count per shot within the dead time, with clamps at few shots
    h = rng.poisson(rng.uniform(0.05, 0.5) * shots / max(tau, 8), size=1024)
    for _ in range(3):
        spot = int(rng.integers(2, 1020))
        h[spot - 1:spot + 2] += rng.binomial(max(shots, 2), 0.15, size=3)
    pre_window = (int(rng.integers(0, 65536)) if seed % 7 == 3 else int(rng.integers(0, 3 * shots + 2)),
                  int(rng.integers(0, 200)))
    taps = [1, 2, 3, 4, 5, 4, 3, 2, 1]
    snapshot = Snapshot(cfg_id=1, profile=profile, zoom=True, profile_b=False, frame_number=0, dump=False,
                        taps=taps, centre=4, offsets=(0,) * 64, windows=(windows,) * 64)
    # the histogram's own level outside the windows, and once more counts than live time allows
    level = float(np.median(h)) * out_of_window_span(profile, windows) / (1 << zoom_shift)
    out_of_window = int(level * rng.uniform(0.5, 1.5))
    if seed == 11:
        out_of_window = shots * 8192
    echoes = process_channel(0, h, snapshot, shots, out_of_window, False, pre_window)
    expected = reference_channel(h, profile, taps, 4, shots, 0, windows, out_of_window, pre_window)
    seen = [(e.bin, e.delta, e.distance, e.track, e.intensity, e.confidence, e.clamped) for e in echoes]
    assert seen == expected
    if shots == 1:
        assert not expected, "one shot leaves D' = 1, so every corrected value is zero"
    elif shots >= 40:
        assert expected, "the random histogram gave no echo, so the comparison would be empty"
