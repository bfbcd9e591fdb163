from . import regmap as rm

NUM_CHANNELS = 64
NUM_SHIFTS = 8
INTENSITY_MAX = 65535

RISE, STAY, FALL = 1, 0, -1


def selected(slot, shift):
    """Slot n of a frame is selected for a channel of shift s when n mod 2^s is 0."""
    return slot % (1 << shift) == 0


def selected_slots(shots, shift):
    return -(-shots // (1 << shift))


def shift_counts(fired_slots):
    """count[s] of the close: the fired slots n with n mod 2^s = 0, for s from 0 to 7."""
    return tuple(sum(1 for n in fired_slots if selected(n, s)) for s in range(NUM_SHIFTS))


def gate_mask(channel_mask, shifts, slot):
    """Channels whose SPAD gate opens for a fired shot in `slot`."""
    mask = 0
    for channel in range(NUM_CHANNELS):
        if channel_mask >> channel & 1 and selected(slot, shifts[channel]):
            mask |= 1 << channel
    return mask


def scaled_intensity(raw, shift, counts):
    if shift == 0:
        return raw
    if counts[shift] == 0:
        return 0
    return min(INTENSITY_MAX, raw * counts[0] // counts[shift])


def manual_shifts(bank, profile):
    return tuple(min(bank.shots[c], profile.shift_max) for c in range(NUM_CHANNELS))


def frame_shifts(bank, profile, table):
    """s_c of a new frame from its profile's ADAPT field, with `table` the AUTO state after the
    boundary's seeding or apply."""
    if profile.adapt == rm.ADAPT_MANUAL:
        return manual_shifts(bank, profile)
    if profile.adapt == rm.ADAPT_AUTO:
        return tuple(table)
    return (0,) * NUM_CHANNELS


def judge(profile, echo, saturated):
    """Rise, fall or stay of one channel from its echo 0 (None when it has none)."""
    if saturated or (echo is not None and echo.raw_intensity >= profile.int_high
                     and echo.confidence >= profile.conf_high):
        return RISE
    if echo is None or echo.raw_intensity < profile.int_low:
        return FALL
    return STAY


class Staged:
    """Results of one AUTO frame, as its close and processing leave them."""

    def __init__(self, cfg_id, profile, profile_b, shifts, counts, results):
        self.cfg_id = cfg_id
        self.profile = profile
        self.profile_b = profile_b
        self.shifts = shifts
        self.counts = counts
        self.results = results  # channel -> RISE, STAY or FALL


def stage(cfg_id, profile, profile_b, shifts, counts, echoes, saturated, flagged=0):
    if profile.adapt != rm.ADAPT_AUTO:
        return None
    first = {echo.channel: echo for echo in echoes if echo.rank == 0}
    results = {c: judge(profile, first.get(c), bool(saturated[c]))
               for c in range(NUM_CHANNELS) if profile.channel_mask >> c & 1 and not flagged >> c & 1}
    return Staged(cfg_id, profile, profile_b, shifts, counts, results)


class AdaptState:
    """AUTO state tables of profiles A and B, changed at each boundary."""

    def __init__(self):
        self.tables = [[0] * NUM_CHANNELS, [0] * NUM_CHANNELS]
        self.seed_id = None  # None until the first boundary after reset
        self.applied = []  # (channel, profile_b, old, new) of the last apply
        self.dropped = []  # (channel, profile_b, cause) of the last apply

    def seed(self, bank):
        for which, profile in enumerate((bank.profile_a, bank.profile_b)):
            self.tables[which] = list(manual_shifts(bank, profile))
        self.seed_id = bank.cfg_id

    def apply(self, staged):
        self.applied = []
        self.dropped = []
        if staged is None:
            return
        table = self.tables[int(staged.profile_b)]
        shots = staged.profile.shots
        for channel, result in staged.results.items():
            old = table[channel]
            shift = staged.shifts[channel]
            if staged.cfg_id != self.seed_id:
                self.dropped.append((channel, staged.profile_b, "id"))
            elif shift != old:
                self.dropped.append((channel, staged.profile_b, "stale"))
            elif staged.counts[shift] != selected_slots(shots, shift):
                self.dropped.append((channel, staged.profile_b, "incomplete"))
            else:
                new = {RISE: min(old + 1, staged.profile.shift_max), FALL: max(old - 1, 0), STAY: old}[result]
                table[channel] = new
                self.applied.append((channel, staged.profile_b, old, new))

    def boundary(self, bank, staged):
        """Seeding or apply at a boundary whose committed bank is `bank`; `staged` is the result of the
        frame that last used the boundary's buffer. Returns the seeding flag."""
        seeding = self.seed_id is None or bank.cfg_id != self.seed_id
        if seeding:
            self.seed(bank)
            self.applied = []
            self.dropped = []
        else:
            self.apply(staged)
        return seeding

    def snapshot(self):
        return tuple(self.tables[0]), tuple(self.tables[1])


def state_word(table, index):
    """ADAPT_STATE word j: the shift of channel 8j + k in bits 4k + 2 to 4k."""
    word = 0
    for k in range(8):
        word |= table[8 * index + k] << (4 * k)
    return word
