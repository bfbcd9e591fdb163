from dataclasses import dataclass
from fractions import Fraction

import numpy as np

from .adapt import scaled_intensity
from .fixed import (AMBIENT_MAX, LN2_Q16, VALUE_MAX, isqrt, log2_fixed, round_half_away, saturate_background,
                    saturate_filtered)

NUM_CHANNELS = 64
NUM_BINS = 1024
SEGMENT_BINS = 512
NUM_WINDOWS = 2
DISTANCE_MAX = (1 << 20) - 1
TRACK_MAX = 16383
VALUE_FRACTION = 8
SHARE_FRACTION = 8  # of W, D, D' and E in pile-up correction
AMBIENT_FRACTION = 16
WEIGHT_FRACTION = 4


@dataclass
class Snapshot:
    cfg_id: int
    profile: object
    zoom: bool
    profile_b: bool
    frame_number: int
    dump: bool
    taps: list
    centre: int
    offsets: tuple
    windows: tuple  # per channel, ((valid, start), (valid, start))
    dma_hist: bool = False
    dma_points: bool = False
    cols: int = 8  # grid columns of the spatial filter
    shifts: tuple = (0,) * 64  # s_c per channel


@dataclass
class ChannelValues:
    """A channel between the ambient stage and the matched filter."""
    values: np.ndarray  # c[i], UQ18.8
    ambient: int  # a, UQ18.16
    variance: int  # a_v, UQ18.16
    saturated: bool
    clamped: bool


@dataclass
class Echo:
    channel: int
    rank: int
    bin: int
    delta: int
    distance: int
    track: int  # raw tick time, for the zoom tracks
    intensity: int
    confidence: int
    windowed: bool
    window: int
    saturated: bool
    clamped: bool
    raw_intensity: int = 0  # I before scaling


def shot_counts(shots):
    """The close's count[s] for s from 0 to 7. A single number stands for a frame whose every slot is
    counted at every shift, as with ADAPT OFF."""
    if isinstance(shots, (int, np.integer)):
        return (int(shots),) * 8
    return tuple(int(value) for value in shots)


def channel_shots(shots, snapshot, channel):
    """S_c, the fired shots of the channel's own selected slots."""
    return shot_counts(shots)[snapshot.shifts[channel]]


def channel_windows(snapshot, channel):
    if not snapshot.zoom:
        return ((0, 0), (0, 0))
    return snapshot.windows[channel]


def is_windowed(snapshot, channel):
    return any(valid for valid, _ in channel_windows(snapshot, channel))


def is_aligned(snapshot, channel):
    """A coarse-binned channel of a SPATIAL frame, whose bins carry the whole ticks of its offset."""
    return bool(snapshot.profile.spatial) and not is_windowed(snapshot, channel)


def offset_ticks(offset):
    """o_t, the zero offset rounded half up to whole ticks."""
    return (offset + 32) >> 6


def segments(windowed):
    if windowed:
        return [(0, SEGMENT_BINS), (SEGMENT_BINS, NUM_BINS)]
    return [(0, NUM_BINS)]


def coates(h, shots, window):
    """Dead-time form on the window sums W[i], which carry 8 fraction bits; returns (c, clamped)."""
    one = 1 << SHARE_FRACTION
    d_prime = np.maximum((shots << SHARE_FRACTION) - window, one)
    e = d_prime - (h << SHARE_FRACTION)
    clamped = bool(np.any(e < one))
    e = np.maximum(e, one)
    logs = log2_fixed(d_prime) - log2_fixed(e)
    c = (shots * logs * LN2_Q16 + (1 << 27)) >> 28
    return np.minimum(c, VALUE_MAX), clamped


def pileup_correct(h, shots, dead_time):
    """Dead-time pile-up correction of one coarse channel; returns (c, clamped)."""
    h = h.astype(np.int64)
    prefix = np.concatenate(([0], np.cumsum(h)))[:-1]
    index = np.arange(NUM_BINS)
    if dead_time == 0:
        window = prefix
    else:
        window = prefix - prefix[np.maximum(0, index - dead_time)]
    return coates(h, shots, window << SHARE_FRACTION)


def pre_window_span(profile, start):
    """s_w in ticks: the fine dead time, clipped at delay 0."""
    return min(profile.fine_dead_time << profile.zoom_shift, start)


def pre_window_share(profile, start, pre_window):
    """R_w[i] of one segment: the pre-window count spread evenly over its span, with 8 fraction bits."""
    share = np.zeros(SEGMENT_BINS, dtype=np.int64)
    span = pre_window_span(profile, start)
    if span == 0:
        return share
    tau = profile.fine_dead_time
    q = -(-(int(pre_window) << 16) // span)
    ahead = np.minimum((tau - np.arange(tau)) << profile.zoom_shift, span)
    share[:tau] = (q * ahead) >> (16 - SHARE_FRACTION)
    return share


def fine_pileup_correct(h, shots, profile, windows, pre_window):
    """Second pass over both window segments of a windowed channel; returns (c, clamped)."""
    tau = profile.fine_dead_time
    c = np.zeros(NUM_BINS, dtype=np.int64)
    clamped = False
    index = np.arange(SEGMENT_BINS)
    for w, (valid, start) in enumerate(windows):
        low = SEGMENT_BINS * w
        segment = h[low:low + SEGMENT_BINS].astype(np.int64)
        prefix = np.concatenate(([0], np.cumsum(segment)))[:-1]
        window = (prefix - prefix[np.maximum(0, index - tau)]) << SHARE_FRACTION
        if valid:
            window = window + pre_window_share(profile, start, pre_window[w])
        c[low:low + SEGMENT_BINS], segment_clamped = coates(segment, shots, window)
        clamped = clamped or segment_clamped
    return c, clamped


def corrected_values(channel, h, snapshot, shots, pre_window):
    """c[i] of one channel by its binning and the profile's pile-up settings; returns (c, clamped)."""
    profile = snapshot.profile
    if is_windowed(snapshot, channel):
        if profile.fine_pileup:
            return fine_pileup_correct(h, shots, profile, channel_windows(snapshot, channel), pre_window)
    elif profile.pileup_enable:
        return pileup_correct(h, shots, profile.dead_time)
    return h.astype(np.int64) << VALUE_FRACTION, False


def out_of_window_span(profile, windows):
    span = 512 << profile.zoom_shift
    covered = np.zeros(1 << 15, dtype=bool)
    for valid, start in windows:
        if valid:
            covered[start:start + span] = True
    gate = covered[profile.gate_start:profile.gate_end]
    return int(np.count_nonzero(~gate))


def ambient_level(c, profile, windowed, windows, out_of_window, shots=0):
    if not windowed:
        start = profile.ambient_start
        total = int(np.sum(c[start:start + profile.ambient_length]))
        return (total << (AMBIENT_FRACTION - VALUE_FRACTION)) // profile.ambient_length
    span = out_of_window_span(profile, windows)
    if span >= 256:
        out_of_window = int(out_of_window)
        if profile.fine_pileup:
            # out-of-window rate corrected for the dead time after each of its detections
            dead = profile.fine_dead_time << profile.zoom_shift
            live = max(1, shots * span - out_of_window * dead)
            return min(AMBIENT_MAX, ((out_of_window * shots) << (AMBIENT_FRACTION + profile.zoom_shift)) // live)
        return min(AMBIENT_MAX, (out_of_window << (AMBIENT_FRACTION + profile.zoom_shift)) // span)
    sums = []
    for w, (valid, _) in enumerate(windows):
        if valid:
            blocks = c[SEGMENT_BINS * w:SEGMENT_BINS * (w + 1)].reshape(8, 64).sum(axis=1)
            sums.extend(int(value) << 2 for value in blocks)
    return min(sums)


# SPATIAL FILTER
def grid_neighbours(channel, cols):
    """(neighbour, is_edge) for the neighbours of a channel that lie in the grid."""
    rows = NUM_CHANNELS // cols
    row, column = divmod(channel, cols)
    found = []
    for row_step in (-1, 0, 1):
        for column_step in (-1, 0, 1):
            if row_step == column_step == 0:
                continue
            r, k = row + row_step, column + column_step
            if 0 <= r < rows and 0 <= k < cols:
                found.append((r * cols + k, row_step == 0 or column_step == 0))
    return found


def filtered_channels(snapshot):
    """Per channel, whether the spatial filter takes it. The same set is the present neighbours."""
    profile = snapshot.profile
    return [bool(profile.spatial) and bool(profile.channel_mask >> c & 1) and not is_windowed(snapshot, c)
            for c in range(NUM_CHANNELS)]


def channel_weights(profile, channel, cols, present):
    """(W_c, [(neighbour, weight, is_edge)]) over the present neighbours."""
    neighbours = [(n, profile.weight_edge if edge else profile.weight_corner, edge)
                  for n, edge in grid_neighbours(channel, cols) if present[n]]
    edges = sum(1 for _, _, edge in neighbours if edge)
    corners = len(neighbours) - edges
    centre = profile.weight_centre + profile.weight_edge * (4 - edges) + profile.weight_corner * (4 - corners)
    return centre, neighbours


def gate_level(profile, ambient):
    """G with 8 fraction bits, from g and the square root of max(a, 1)."""
    root = isqrt(max(ambient, 1 << AMBIENT_FRACTION) << AMBIENT_FRACTION)
    return (profile.spatial_gate * root) >> 12


def spatial_filter(stage, snapshot):
    """Filtered copies of the channels of a SPATIAL frame. Other channels are returned as they are."""
    profile = snapshot.profile
    present = filtered_channels(snapshot)
    out = []
    for channel, own in enumerate(stage):
        if not present[channel]:
            out.append(own)
            continue
        centre, neighbours = channel_weights(profile, channel, snapshot.cols, present)
        x = own.values
        gate = gate_level(profile, own.ambient)
        weight = np.full(NUM_BINS, profile.weight_centre + 4 * (profile.weight_edge + profile.weight_corner),
                         dtype=np.int64)
        total = np.zeros(NUM_BINS, dtype=np.int64)
        for n, w, _ in neighbours:
            other = stage[n].values
            kept = np.ones(NUM_BINS, dtype=bool) if profile.spatial_gate == 0 else other <= 2 * x + gate
            # an ungated neighbour takes its weight back from the centre
            weight -= w * kept
            total += w * other * kept
        y = weight * x + total
        rounded = (y + (1 << (WEIGHT_FRACTION - 1))) >> WEIGHT_FRACTION
        clipped = bool(np.any(rounded > VALUE_MAX))
        ambient = centre * own.ambient + sum(w * stage[n].ambient for n, w, _ in neighbours)
        variance = centre * centre * own.ambient + sum(w * w * stage[n].ambient for n, w, _ in neighbours)
        weighted = [stage[n] for n, w, _ in neighbours if w]
        out.append(ChannelValues(
            values=np.minimum(rounded, VALUE_MAX),
            ambient=min(AMBIENT_MAX, ambient >> WEIGHT_FRACTION),
            variance=min(AMBIENT_MAX, variance >> (2 * WEIGHT_FRACTION)),
            saturated=own.saturated or clipped or any(n.saturated for n in weighted),
            clamped=own.clamped or any(n.clamped for n in weighted)))
    return out


def matched_filter(c, taps, windowed):
    y = np.zeros(NUM_BINS, dtype=np.int64)
    kernel = np.array(taps, dtype=np.int64)
    for low, high in segments(windowed):
        y[low:high] = np.convolve(c[low:high], kernel)[:high - low]
    return saturate_filtered(y)


def threshold(ambient, taps, k, variance_level=None):
    """(B, sigma, T). The variance level a_v defaults to the ambient level."""
    sum_k = sum(taps)
    sum_k2 = sum(t * t for t in taps)
    background = ambient * sum_k
    variance = (ambient if variance_level is None else variance_level) * sum_k2
    sigma = isqrt(variance << AMBIENT_FRACTION)
    return background, sigma, background + ((k * sigma) >> 4)


def candidates(y, radius, windowed, tolerance=0.0):
    """Candidate bins in segment order by the NMS rule. With a tolerance, two values within it of
    each other, relative to the larger magnitude, count as equal."""
    found = []
    for low, high in segments(windowed):
        seg = y[low:high]
        n = high - low
        ok = np.zeros(n, dtype=bool)
        ok[1:n - 1] = True
        for j in range(1, radius + 1):
            rise = seg[j:] - seg[:-j]
            scale = tolerance * np.maximum(1.0, np.maximum(np.abs(seg[j:]), np.abs(seg[:-j]))) if tolerance else 0
            left = np.ones(n, dtype=bool)
            left[j:] = rise > scale
            right = np.ones(n, dtype=bool)
            right[:-j] = rise <= scale
            ok &= left & right
        found.extend(int(i) + low for i in np.nonzero(ok)[0])
    return found


def neighbourhood(y, i, windowed, background):
    low, high = (0, NUM_BINS)
    if windowed:
        low, high = (0, SEGMENT_BINS) if i < SEGMENT_BINS else (SEGMENT_BINS, NUM_BINS)
    return [int(y[j]) if low <= j < high else background for j in range(i - 2, i + 3)]


DROP_BITS = 15  # reduced drops of the centroid weights
WEIGHT_BITS = 16  # reduced weights, set by the peak weight


def shared_weights(values, background):
    """U[-2..2]: the outer weights capped at the peak weight and shared by the two drops, on
    operands reduced to 15 and 16 bits."""
    ym2, ym1, y0, yp1, yp2 = values
    weights = [max(v - background, 0) for v in values]
    weights[0] = min(weights[0], weights[2])
    weights[4] = min(weights[4], weights[2])
    rise, fall = y0 - ym1, y0 - yp1
    drop_shift = max(0, (rise | fall).bit_length() - DROP_BITS)
    rise, fall = rise >> drop_shift, fall >> drop_shift
    weight_shift = max(0, weights[2].bit_length() - WEIGHT_BITS)
    reduced = [w >> weight_shift for w in weights]
    total = rise + fall
    return [fall * reduced[0], total * reduced[1], total * reduced[2], total * reduced[3], rise * reduced[4]]


def interpolate(values, background, centroid):
    ym2, ym1, y0, yp1, yp2 = values
    if not centroid:
        return round_half_away(Fraction(32 * (yp1 - ym1), 2 * y0 - ym1 - yp1))
    weights = shared_weights(values, background)
    return round_half_away(Fraction(64 * sum(j * w for j, w in zip(range(-2, 3), weights)), sum(weights)))


def raw_distance(i, delta, centre, profile, windowed, windows):
    p = i - centre
    if not windowed:
        return ((p * 64) + delta + 32) << profile.bin_shift
    w = 1 if i >= SEGMENT_BINS else 0
    return windows[w][1] * 64 + (((p - SEGMENT_BINS * w) * 64 + delta + 32) << profile.zoom_shift)


def distance_of(i, delta, centre, profile, windowed, windows, offset, aligned=False):
    if aligned:
        offset -= offset_ticks(offset) << 6
    value = raw_distance(i, delta, centre, profile, windowed, windows) + offset
    return min(max(value, 0), DISTANCE_MAX)


def track_position(i, delta, centre, profile, windowed, windows, offset=0, aligned=False):
    # the zero offset never moves a window, so tracks use the distance without it, in raw ticks
    position = raw_distance(i, delta, centre, profile, windowed, windows) >> 6
    if aligned:
        position -= offset_ticks(offset)
    return min(max(position, 0), TRACK_MAX)


def channel_stage(channel, h, snapshot, shots, out_of_window, saturated, pre_window=(0, 0)):
    """Corrected values and ambient level of one channel, ahead of the spatial filter."""
    profile = snapshot.profile
    windows = channel_windows(snapshot, channel)
    windowed = is_windowed(snapshot, channel)
    c, clamped = corrected_values(channel, h, snapshot, shots, pre_window)
    ambient = ambient_level(c, profile, windowed, windows, out_of_window, shots)
    return ChannelValues(values=c, ambient=ambient, variance=ambient, saturated=bool(saturated), clamped=clamped)


def detect(channel, values, snapshot, shots=0):
    """Matched filter, threshold, peak search and ranging of one channel."""
    profile = snapshot.profile
    counts = shot_counts(shots)
    shift = snapshot.shifts[channel]
    windows = channel_windows(snapshot, channel)
    windowed = is_windowed(snapshot, channel)
    aligned = is_aligned(snapshot, channel)
    offset = snapshot.offsets[channel]
    y = matched_filter(values.values, snapshot.taps, windowed)
    background, sigma, limit = threshold(values.ambient, snapshot.taps, profile.threshold_k, values.variance)
    carried = saturate_background(background >> (AMBIENT_FRACTION - VALUE_FRACTION))
    ranked = sorted(candidates(y, profile.nms_radius, windowed), key=lambda i: (-int(y[i]), i))
    echoes = []
    for i in ranked:
        if len(echoes) == 4 or int(y[i]) << (AMBIENT_FRACTION - VALUE_FRACTION) <= limit:
            break
        neighbours = neighbourhood(y, i, windowed, carried)
        delta = interpolate(neighbours, carried, profile.centroid)
        height = int(y[i]) - carried
        raw = min(65535, max(0, height) >> VALUE_FRACTION)
        confidence = 255 if sigma == 0 else min(255, (height << 11) // sigma)
        echoes.append(Echo(channel=channel, rank=len(echoes), bin=i, delta=delta,
                           distance=distance_of(i, delta, snapshot.centre, profile, windowed, windows, offset,
                                                aligned),
                           track=track_position(i, delta, snapshot.centre, profile, windowed, windows, offset,
                                                aligned),
                           intensity=scaled_intensity(raw, shift, counts), confidence=confidence,
                           windowed=windowed, window=1 if windowed and i >= SEGMENT_BINS else 0,
                           saturated=values.saturated, clamped=values.clamped, raw_intensity=raw))
    return echoes


def process_channel(channel, h, snapshot, shots, out_of_window, saturated, pre_window=(0, 0)):
    """One channel on its own, so without the spatial filter."""
    stage = channel_stage(channel, h, snapshot, channel_shots(shots, snapshot, channel), out_of_window, saturated,
                          pre_window)
    return detect(channel, stage, snapshot, shots)


def frame_stage(hist, snapshot, shots, out_of_window, saturated, pre_window=None):
    """Every channel of a frame as the matched filter takes it, after the spatial filter."""
    stage = []
    for channel in range(NUM_CHANNELS):
        pre = (0, 0) if pre_window is None else tuple(int(v) for v in pre_window[channel])
        stage.append(channel_stage(channel, hist[channel], snapshot, channel_shots(shots, snapshot, channel),
                                   int(out_of_window[channel]), saturated[channel], pre))
    if snapshot.profile.spatial:
        stage = spatial_filter(stage, snapshot)
    return stage


def process_frame(hist, snapshot, shots, out_of_window, saturated, pre_window=None):
    stage = frame_stage(hist, snapshot, shots, out_of_window, saturated, pre_window)
    echoes = []
    for channel in range(NUM_CHANNELS):
        echoes.extend(detect(channel, stage[channel], snapshot, shots))
    return echoes
