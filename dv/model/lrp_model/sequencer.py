from collections import deque

from .regmap import SAFETY_WINDOW

LFSR_SEED = 0xACE1
LFSR_TAPS = 0xB400


def lfsr_advance(state):
    return (state >> 1) ^ (LFSR_TAPS if state & 1 else 0)


def dither(state, amplitude, enable):
    if not enable:
        return 0
    return ((state * (2 * amplitude + 1)) >> 16) - amplitude


def frame_slots(boundary, profile, state):
    """Slot cycles of one frame, the next scheduled boundary and the LFSR state after it."""
    slots = []
    time = boundary
    for _ in range(profile.shots):
        state = lfsr_advance(state)
        slots.append(time)
        time += profile.period_cyc + dither(state, profile.dither_amplitude, profile.dither_enable)
    return slots, time, state


def frame_close(slots, profile):
    return slots[-1] + profile.spad_off + profile.tdc_bound


class Limiter:
    """Sliding-window trigger budget on fired shots of one reset epoch."""

    def __init__(self, release_cycle, cap=1024, window=SAFETY_WINDOW):
        self.blocked_until = release_cycle + window
        self.cap = cap
        self.window = window
        self.fired = deque()

    def permits(self, cycle):
        if cycle < self.blocked_until:
            return False
        while self.fired and self.fired[0] < cycle - (self.window - 1):
            self.fired.popleft()
        return len(self.fired) < self.cap

    def fire(self, cycle):
        self.fired.append(cycle)


def max_window_count(triggers, window=SAFETY_WINDOW):
    """Largest number of triggers in any run of `window` consecutive cycles."""
    best = 0
    start = 0
    for end, cycle in enumerate(triggers):
        while cycle - triggers[start] >= window:
            start += 1
        best = max(best, end - start + 1)
    return best
