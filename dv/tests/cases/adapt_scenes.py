from dataclasses import replace

import numpy as np

from lrp_model import regmap as rm
from lrp_model.gen import TICK_LIMIT, base_profile

SPIKE_KERNEL = [1]  # a single tap, so echo 0's intensity is the count of its bin less the background
INT_LOW = 40
INT_HIGH = 160
CONF_HIGH = 96  # 12 sigma, above K = 64


def adaptive(profile, adapt, shift_max, conf_high=0, int_low=0, int_high=0):
    return replace(profile, adapt=adapt, shift_max=shift_max, conf_high=conf_high, int_low=int_low,
                   int_high=int_high)


def auto(profile, shift_max, conf_high=CONF_HIGH, int_low=INT_LOW, int_high=INT_HIGH):
    return adaptive(profile, rm.ADAPT_AUTO, shift_max, conf_high, int_low, int_high)


def manual(profile, shift_max):
    return adaptive(profile, rm.ADAPT_MANUAL, shift_max)


def fewest_shots(shift_max):
    """Fewest shots that validation accepts with ADAPT on: 16 selected slots at SHIFT_MAX."""
    return 15 * (1 << shift_max) + 1


def short_slot_profile(**fields):
    """Coarse profile of 400-cycle slots with the default SPAD window, 64 shots."""
    return base_profile(**{"shots": 64, "period_cyc": 400, "dither_amplitude": 16, **fields})


def selected(slot, shift):
    return slot % (1 << shift) == 0


def shift_counts(fired_slots):
    """count[s] for s from 0 to 7: the fired slots n with n mod 2^s = 0."""
    return [sum(1 for n in fired_slots if n % (1 << s) == 0) for s in range(8)]


class ChannelScene:
    """Per-shot events with an ambient rate and Poisson returns of its own for every channel."""

    def __init__(self, ambient, targets, sigma_ticks=0.0, start_max=40, dead_ticks=0):
        self.ambient = ambient  # channel -> rate per tick and shot
        self.targets = targets  # channel -> [(delay_ticks, photons_per_shot)]
        self.sigma_ticks = sigma_ticks
        self.start_max = start_max
        self.dead_ticks = dead_ticks

    def shot(self, rng, profile):
        start = int(rng.integers(0, self.start_max + 1))
        span = profile.gate_end - profile.gate_start
        events = []
        for channel in range(64):
            rate = self.ambient.get(channel, 0.0)
            count = rng.poisson(rate * span) if rate else 0
            delays = [int(d) for d in rng.integers(profile.gate_start, profile.gate_end, size=count)]
            for delay, photons in self.targets.get(channel, []):
                hits = rng.poisson(photons)
                if self.sigma_ticks:
                    delays += [int(d) for d in np.rint(rng.normal(delay, self.sigma_ticks, size=hits))]
                else:
                    delays += [int(delay)] * hits
            if self.dead_ticks:
                kept = []
                for delay in sorted(delays):
                    if not kept or delay > kept[-1] + self.dead_ticks:
                        kept.append(delay)
                delays = kept
            events += [(channel, start + delay) for delay in delays if 0 <= start + delay < TICK_LIMIT]
        events.sort(key=lambda item: item[1])
        return start, events


def fill(case, frames, profile, scene, shots=None, extras=None, raw=None):
    """Events of every shot of `frames`. extras(frame, ordinal) gives added (channel, delay) events, and
    raw(frame, ordinal, start) the X lines of the shot, which replace its scene events."""
    close = profile.spad_off + profile.tdc_bound
    for frame in frames:
        for ordinal in range(shots or profile.shots):
            start, events = scene.shot(case.rng, profile)
            lines = raw(frame, ordinal, start) if raw else ()
            if lines:
                events = []  # the injected events keep lanes of their own in the marker's cycle
            if extras:
                events = sorted(events + [(c, start + d) for c, d in extras(frame, ordinal)], key=lambda e: e[1])
            case.shot_events(frame, ordinal, start, events, close, lines)


def state_words(states):
    """ADAPT_STATE words of 64 shifts."""
    return [sum((states[8 * j + k] & 7) << 4 * k for k in range(8)) for j in range(8)]


def expect_state(case, states, which="A", channels=range(64)):
    """ADAPT_STATE reads that must show `states` for `channels`, other channels only read."""
    base = rm.ADAPT_STATE_A if which == "A" else rm.ADAPT_STATE_B
    words = state_words(states)
    for j in range(8):
        mask = sum(7 << 4 * k for k in range(8) if 8 * j + k in channels)
        case.read(base + 4 * j, words[j], mask)


def read_frame(case, profiles="A"):
    """The LF set with its shot counts, and the AUTO state of each named profile."""
    case.read_last_frame()
    case.read_shift_shots()
    for which in profiles:
        case.read_adapt_state(which)
