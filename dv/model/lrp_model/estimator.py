import numpy as np
from scipy.signal import find_peaks, lfilter

from .fixed import FILTERED_MAX, FILTERED_MIN
from .process import (NUM_BINS, NUM_CHANNELS, SEGMENT_BINS, WEIGHT_FRACTION, candidates, channel_shots, channel_weights,
                      channel_windows, filtered_channels, frame_stage, is_aligned, is_windowed, matched_filter,
                      offset_ticks, out_of_window_span, pre_window_span, segments)

# Values that are equal in exact arithmetic come out of the float64 sums a few units in the last
# place apart, in either direction. Peak search decides a tie by the lower bin, so values this
# close count as equal.
TIE_TOLERANCE = 1e-12


def pileup_float(h, shots, dead_time):
    h = h.astype(np.float64)
    prefix = np.concatenate(([0.0], np.cumsum(h)))[:-1]
    index = np.arange(NUM_BINS)
    window = prefix if dead_time == 0 else prefix - prefix[np.maximum(0, index - dead_time)]
    d_prime = np.maximum(shots - window, 1.0)
    e = np.maximum(d_prime - h, 1.0)
    return shots * np.log(d_prime / e)


def fine_pileup_float(h, shots, profile, windows, pre_window):
    """Continuous dead-time form per window segment, the pre-window count spread evenly over its span."""
    tau = profile.fine_dead_time
    c = np.zeros(NUM_BINS)
    index = np.arange(SEGMENT_BINS)
    for w, (valid, start) in enumerate(windows):
        low = SEGMENT_BINS * w
        segment = h[low:low + SEGMENT_BINS].astype(np.float64)
        prefix = np.concatenate(([0.0], np.cumsum(segment)))[:-1]
        window = prefix - prefix[np.maximum(0, index - tau)]
        span = pre_window_span(profile, start)
        if valid and span:
            ahead = np.minimum((tau - index[:tau]) * float(1 << profile.zoom_shift), span)
            window[:tau] += pre_window[w] * ahead / span
        d_prime = np.maximum(shots - window, 1.0)
        e = np.maximum(d_prime - segment, 1.0)
        c[low:low + SEGMENT_BINS] = shots * np.log(d_prime / e)
    return c


def ambient_float(c, profile, windowed, windows, out_of_window, shots=0):
    if not windowed:
        start = profile.ambient_start
        return float(np.mean(c[start:start + profile.ambient_length]))
    span = out_of_window_span(profile, windows)
    if span >= 256:
        if profile.fine_pileup:
            dead = profile.fine_dead_time * float(1 << profile.zoom_shift)
            live = max(1.0, float(shots) * span - float(out_of_window) * dead)
            return float(out_of_window) * shots * (1 << profile.zoom_shift) / live
        return out_of_window * (1 << profile.zoom_shift) / span
    means = []
    for w, (valid, _) in enumerate(windows):
        if valid:
            means.extend(c[SEGMENT_BINS * w:SEGMENT_BINS * (w + 1)].reshape(8, 64).mean(axis=1))
    return float(min(means))


def corrected_float(channel, h, snapshot, shots, pre_window):
    profile = snapshot.profile
    windows = channel_windows(snapshot, channel)
    if is_windowed(snapshot, channel):
        if profile.fine_pileup:
            return fine_pileup_float(h, shots, profile, windows, pre_window)
    elif profile.pileup_enable:
        return pileup_float(h, shots, profile.dead_time)
    return h.astype(np.float64)


def spatial_float(values, ambients, snapshot):
    """The spatial filter on float values: the same kernel, presence and gate rules, without rounding.
    Returns (values, ambient levels, variance levels) per channel."""
    profile = snapshot.profile
    present = filtered_channels(snapshot)
    scale = float(1 << WEIGHT_FRACTION)
    g = profile.spatial_gate / scale
    out_values, out_ambients, out_variances = [], [], []
    for channel in range(NUM_CHANNELS):
        x = values[channel]
        a = ambients[channel]
        if not present[channel]:
            out_values.append(x)
            out_ambients.append(a)
            out_variances.append(a)
            continue
        centre, neighbours = channel_weights(profile, channel, snapshot.cols, present)
        gate = g * np.sqrt(max(a, 1.0))
        weight = np.full(NUM_BINS, (profile.weight_centre + 4 * (profile.weight_edge + profile.weight_corner)) / scale)
        total = np.zeros(NUM_BINS)
        for n, w, _ in neighbours:
            kept = np.ones(NUM_BINS, dtype=bool) if g == 0 else values[n] <= 2 * x + gate
            weight -= w / scale * kept
            total += w / scale * values[n] * kept
        out_values.append(weight * x + total)
        out_ambients.append(centre / scale * a + sum(w / scale * ambients[n] for n, w, _ in neighbours))
        out_variances.append((centre / scale) ** 2 * a + sum((w / scale) ** 2 * ambients[n] for n, w, _ in neighbours))
    return out_values, out_ambients, out_variances


def channel_float(channel, h, snapshot, shots, out_of_window, pre_window):
    """Float corrected values and ambient level of one channel."""
    c = corrected_float(channel, h, snapshot, shots, pre_window)
    windowed = is_windowed(snapshot, channel)
    return c, ambient_float(c, snapshot.profile, windowed, channel_windows(snapshot, channel), out_of_window, shots)


def ranked_float(y, radius, windowed):
    """Candidates by y descending, and equal y (within the tolerance) by lower bin first."""
    ranked = []
    group = []
    for i in sorted(candidates(y, radius, windowed, TIE_TOLERANCE), key=lambda i: -y[i]):
        if group and y[group[0]] - y[i] > TIE_TOLERANCE * max(1.0, abs(y[group[0]]), abs(y[i])):
            ranked += sorted(group)
            group = []
        group.append(i)
    return ranked + sorted(group)


def peaks_float(channel, c, ambient, variance, snapshot):
    """Float64 echoes of one channel from its values: list of (bin, distance in 1/64 tick, bin size)."""
    profile = snapshot.profile
    windows = channel_windows(snapshot, channel)
    windowed = is_windowed(snapshot, channel)
    taps = np.array(snapshot.taps, dtype=np.float64)
    y = np.zeros(NUM_BINS)
    for low, high in segments(windowed):
        y[low:high] = lfilter(taps, [1.0], c[low:high])
    background = ambient * taps.sum()
    sigma = np.sqrt(variance * np.sum(taps * taps))
    limit = background + profile.threshold_k / 16.0 * sigma
    ranked = ranked_float(y, profile.nms_radius, windowed)
    echoes = []
    for i in ranked:
        if len(echoes) == 4 or y[i] <= limit:
            break
        low, high = (0, NUM_BINS)
        if windowed:
            low, high = (0, SEGMENT_BINS) if i < SEGMENT_BINS else (SEGMENT_BINS, NUM_BINS)
        values = [y[j] if low <= j < high else background for j in range(i - 2, i + 3)]
        if profile.centroid:
            weights = np.maximum(np.array(values) - background, 0.0)
            rise = max(values[2] - values[1], 0.0)
            fall = max(values[2] - values[3], 0.0)
            weights[0] = min(weights[0], weights[2]) * fall / (rise + fall)
            weights[4] = min(weights[4], weights[2]) * rise / (rise + fall)
            delta = float(np.dot(np.arange(-2, 3), weights) / weights.sum())
        else:
            delta = 0.5 * (values[3] - values[1]) / (2 * values[2] - values[1] - values[3])
        p = i - snapshot.centre
        offset = snapshot.offsets[channel]
        if is_aligned(snapshot, channel):
            # the bins already carry the whole ticks of the offset
            offset -= offset_ticks(offset) * 64
        if windowed:
            w = 1 if i >= SEGMENT_BINS else 0
            distance = windows[w][1] * 64 + ((p - SEGMENT_BINS * w + delta) * 64 + 32) * (1 << profile.zoom_shift)
            scale = 64 << profile.zoom_shift
        else:
            distance = ((p + delta) * 64 + 32) * (1 << profile.bin_shift)
            scale = 64 << profile.bin_shift
        echoes.append((i, distance + offset, scale))
    return echoes


def estimate_channel(channel, h, snapshot, shots, out_of_window, pre_window=(0, 0)):
    """Float64 echoes of one channel on its own, so without the spatial filter."""
    c, ambient = channel_float(channel, h, snapshot, channel_shots(shots, snapshot, channel), out_of_window,
                               pre_window)
    return peaks_float(channel, c, ambient, ambient, snapshot)


def estimate_frame(hist, snapshot, shots, out_of_window, pre_window=None):
    """Float64 echoes of every channel of a frame, through the spatial filter when the profile sets it."""
    values, ambients = [], []
    for channel in range(NUM_CHANNELS):
        pre = (0, 0) if pre_window is None else tuple(int(v) for v in pre_window[channel])
        c, ambient = channel_float(channel, hist[channel], snapshot, channel_shots(shots, snapshot, channel),
                                   int(out_of_window[channel]), pre)
        values.append(c)
        ambients.append(ambient)
    variances = ambients
    if snapshot.profile.spatial:
        values, ambients, variances = spatial_float(values, ambients, snapshot)
    return [peaks_float(channel, values[channel], ambients[channel], variances[channel], snapshot)
            for channel in range(NUM_CHANNELS)]


def compare_channels(hist, snapshot, shots, out_of_window, fixed_echoes, pre_window=None):
    """Matches fixed-point echoes (channel, bin, distance) against float64 ones within one bin.
    Returns per channel (errors in bins of matched peaks, matched, fixed only, float only)."""
    by_channel = [[] for _ in range(NUM_CHANNELS)]
    for channel, bin_index, distance in fixed_echoes:
        by_channel[channel].append((bin_index, distance))
    estimates = estimate_frame(hist, snapshot, shots, out_of_window, pre_window)
    results = []
    for channel in range(NUM_CHANNELS):
        unused = list(estimates[channel])
        errors = []
        fixed_only = 0
        for bin_index, distance in by_channel[channel]:
            best = None
            for item in unused:
                if abs(item[0] - bin_index) <= 1 and (best is None or abs(item[0] - bin_index) < abs(best[0] - bin_index)):
                    best = item
            if best is None:
                fixed_only += 1
                continue
            unused.remove(best)
            errors.append(abs(distance - best[1]) / best[2])
        results.append((errors, len(errors), fixed_only, len(unused)))
    return results


# SCIPY CROSS-CHECKS
def check_filter(c, taps, windowed):
    """Integer filter against lfilter per segment; returns the number of differing bins."""
    fixed = matched_filter(c, taps, windowed)
    reference = np.zeros(NUM_BINS)
    for low, high in segments(windowed):
        reference[low:high] = lfilter(np.array(taps, dtype=np.float64), [1.0], c[low:high].astype(np.float64))
    reference = np.clip(np.round(reference), FILTERED_MIN, FILTERED_MAX)
    return int(np.count_nonzero(fixed != reference))


def check_peaks(y, windowed):
    """NMS candidates at radius 1 against find_peaks; differences sorted by rule."""
    ours = set(candidates(y, 1, windowed))
    theirs = set()
    for low, high in segments(windowed):
        peaks, _ = find_peaks(y[low:high].astype(np.float64))
        theirs.update(int(p) + low for p in peaks)
    rules = {"plateau": 0, "edge": 0, "unexplained": 0}
    for index in ours ^ theirs:
        bounds = segments(windowed)
        low, high = next((lo, hi) for lo, hi in bounds if lo <= index < hi)
        if index in (low, high - 1):
            rules["edge"] += 1
        elif y[index] == y[index - 1] or y[index] == y[index + 1] or plateau_member(y, index, low, high):
            rules["plateau"] += 1
        else:
            rules["unexplained"] += 1
    return len(ours & theirs), rules


def plateau_member(y, index, low, high):
    left = index
    while left > low and y[left - 1] == y[index]:
        left -= 1
    right = index
    while right < high - 1 and y[right + 1] == y[index]:
        right += 1
    return right > left


def crosscheck_frame(hist, snapshot, shots, pre_window=None, out_of_window=None):
    filter_diffs = 0
    agree = 0
    rules = {"plateau": 0, "edge": 0, "unexplained": 0}
    if out_of_window is None:
        out_of_window = np.zeros(NUM_CHANNELS, dtype=np.int64)
    # the saturation flags do not change the values
    stage = frame_stage(hist, snapshot, shots, out_of_window, [False] * NUM_CHANNELS, pre_window)
    for channel in range(NUM_CHANNELS):
        windowed = is_windowed(snapshot, channel)
        c = stage[channel].values
        filter_diffs += check_filter(c, snapshot.taps, windowed)
        y = matched_filter(c, snapshot.taps, windowed)
        same, channel_rules = check_peaks(y, windowed)
        agree += same
        for key, value in channel_rules.items():
            rules[key] += value
    return filter_diffs, agree, rules
