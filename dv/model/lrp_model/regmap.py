from dataclasses import dataclass, field

# REGISTER OFFSETS
ID = 0x000
CTRL = 0x004
STATUS = 0x008
ACTIVE_ID = 0x00C
COMMIT = 0x010
COMMIT_STATUS = 0x014
IRQ_STATUS = 0x018
IRQ_ENABLE = 0x01C
SAFETY_CAP = 0x020
CAL_ADDR = 0x024
CAL_DATA = 0x028
MODE = 0x02C
KERNEL_META = 0x030
PROFILE_A = 0x040
PROFILE_B = 0x080
RUN_PROFILE = 0x0C0
FRAMES_STARTED = 0x100
FRAMES_DONE = 0x104
HELD_CYCLES = 0x108
UNATTRIBUTED = 0x10C
STRAY_MARKERS = 0x110
COUNTER_CLEAR = 0x114
LF_NUMBER = 0x120
LF_INFO = 0x124
LF_SHOTS = 0x128
LF_ACCEPTED = 0x12C
LF_GATED = 0x130
LF_OUT_OF_WINDOW = 0x134
LF_MISSED = 0x138
LF_DROPPED = 0x13C
LF_SAT_LOST = 0x140
LF_SHIFT_SHOTS = 0x144  # four words, count[2n] and count[2n + 1]
ADAPT_STATE_A = 0x180  # eight words, eight channels of 4 bits each
ADAPT_STATE_B = 0x1A0
DMA_CTRL = 0x200
DMA_STATUS = 0x204
DMA_ERR_ADDR = 0x208
DMA_HIST_BASE = 0x20C
DMA_POINTS_BASE = 0x210
DESC_SEL = 0x214
DIM_OFFSET = 0x218
DIM_STRIDE = 0x21C
DIM_SIZE = 0x220
MOD_CTRL = 0x224
MOD_DISP = 0x228
DESC_COUNT = 0x22C
DMA_LOAD = 0x230
AGE_LOWER_HIST = 0x234
AGE_HIGHER_HIST = 0x238
AGE_LOWER_POINTS = 0x23C
AGE_HIGHER_POINTS = 0x240
LF_SHIFTS = 0x160  # eight words, eight channels of 4 bits each
LD_NUMBER = 0x280
LD_INFO = 0x284
LD_LENGTH = 0x288
LD_SHIFTS = 0x290  # eight words, eight channels of 4 bits each
LF_ECC = 0x154
LF_UE_MASK_LO = 0x158
LF_UE_MASK_HI = 0x15C
LD_UE_MASK_LO = 0x2B0
LD_UE_MASK_HI = 0x2B4
ECC_STATUS = 0x300
ECC_CE_COUNT = 0x304
ECC_UE_COUNT = 0x308
ECC_UE_CAPTURE = 0x30C
ECC_INJECT = 0x310
ECC_INJECT_FIELDS = 0x7FFFFF7F  # every field but ARM, which reads ARMED

ID_VALUE = 0x4C525015
COMMIT_CYCLES = 9
SAFETY_WINDOW = 333_500  # cycles, 1 ms at the fastest clock of 333.5 MHz
INIT_SWEEP_CYCLES = 1024
PROCESSING_CYCLES = 17000
SPATIAL_CHANNEL_CYCLES = 256  # filter delay per channel of look-ahead
SPAD_WINDOW_MAX = 682

# PROFILE BLOCK
BINNING, SHOTS, PERIOD, CHMASK_LO, CHMASK_HI, SPAD, GATE, RANGE, AMBIENT, PILEUP, DETECT, DUMP = range(0, 0x30, 4)
SPATIAL, WEIGHTS = 0x30, 0x34
ADAPT, MARKS = 0x38, 0x3C
PROFILE_MASKS = {
    BINNING: 0x0000F33F,
    SHOTS: 0x0000FFFF,
    PERIOD: 0x80FFFFFF,
    CHMASK_LO: 0xFFFFFFFF,
    CHMASK_HI: 0xFFFFFFFF,
    SPAD: 0x0FFF0FFF,
    GATE: 0x7FFF3FFF,
    RANGE: 0x0FFF7FFF,
    AMBIENT: 0x07FF03FF,
    PILEUP: 0xFF01FF01,
    DETECT: 0x0017FF03,
    DUMP: 0x000000FF,
    SPATIAL: 0x0000FF01,
    WEIGHTS: 0x00FFFFFF,
    ADAPT: 0x0000FF73,
    MARKS: 0xFFFFFFFF,
}

# ADAPT FIELD
ADAPT_OFF = 0
ADAPT_MANUAL = 1
ADAPT_AUTO = 2
SHIFT_LIMIT = 7
ADAPT_SHOTS_MIN = 16  # selected slots of a channel at SHIFT_MAX

RW_MASKS = {
    CTRL: 0x1,
    IRQ_ENABLE: 0x1FFF,
    CAL_ADDR: 0x3FF,
    MODE: 0x33,
    DMA_CTRL: 0x3,
    DMA_HIST_BASE: 0xFFFFFFF0,
    DMA_POINTS_BASE: 0xFFFFFFF0,
    DESC_SEL: 0x7,
    DIM_OFFSET: 0xFFFFFFFF,
    DIM_STRIDE: 0xFFFFFFFF,
    DIM_SIZE: 0xFFFF,
    MOD_CTRL: 0xFFFF0133,
    MOD_DISP: 0xFFFFFFFF,
    DESC_COUNT: 0x177,
}
for _n in range(4):
    RW_MASKS[KERNEL_META + 4 * _n] = 0x00000F1F
for _base in (PROFILE_A, PROFILE_B):
    for _offset, _mask in PROFILE_MASKS.items():
        RW_MASKS[_base + _offset] = _mask

RO_REGS = {ID, STATUS, ACTIVE_ID, COMMIT_STATUS, FRAMES_STARTED, FRAMES_DONE, HELD_CYCLES,
           UNATTRIBUTED, STRAY_MARKERS, LF_NUMBER, LF_INFO, LF_SHOTS, LF_ACCEPTED, LF_GATED,
           LF_OUT_OF_WINDOW, LF_MISSED, LF_DROPPED, LF_SAT_LOST, DMA_ERR_ADDR, AGE_LOWER_HIST,
           AGE_HIGHER_HIST, AGE_LOWER_POINTS, AGE_HIGHER_POINTS}
RO_REGS |= {RUN_PROFILE + offset for offset in PROFILE_MASKS}
RO_REGS |= {LF_SHIFT_SHOTS + 4 * n for n in range(4)}
RO_REGS |= {base + 4 * j for base in (ADAPT_STATE_A, ADAPT_STATE_B) for j in range(8)}
RO_REGS |= {LD_NUMBER, LD_INFO, LD_LENGTH}
RO_REGS |= {base + 4 * j for base in (LF_SHIFTS, LD_SHIFTS) for j in range(8)}
RO_REGS |= {LF_ECC, LF_UE_MASK_LO, LF_UE_MASK_HI, LD_UE_MASK_LO, LD_UE_MASK_HI, ECC_CE_COUNT, ECC_UE_COUNT,
            ECC_UE_CAPTURE}
WO_REGS = {COMMIT, COUNTER_CLEAR, DMA_LOAD}
SPECIAL_REGS = {IRQ_STATUS, SAFETY_CAP, CAL_DATA, DMA_STATUS, ECC_STATUS, ECC_INJECT}
ALL_REGS = set(RW_MASKS) | RO_REGS | WO_REGS | SPECIAL_REGS

CAL_OFFSETS, CAL_KERNELS, CAL_WINDOWS, CAL_SHOTS = range(4)
CAL_SIZES = {0: 64, 1: 64, 2: 128, 3: 64}
CAL_MASKS = {0: 0xFFFF, 1: 0xFF, 2: 0x80003FFF, 3: 0x7}

# REASON CODES
REASON_NONE = 0
GATE_RANGE = 1
BINS_MEMORY = 2
FRAME_SHORT = 3
SPAD_LATE = 4
SLOT_SHORT = 5
DEAD_TIME = 6
ZERO_SHOTS = 7
KERNEL = 8
ZOOM_WINDOW = 9
FIELD_RANGE = 10
FINE_DEAD_TIME = 11
SPATIAL_WEIGHTS = 12
SPATIAL_ADAPT = 13
ADAPT_SHOTS = 14
ADAPT_MARKS = 15

# INTERRUPTS
IRQ_FRAME_DONE = 0
IRQ_COMMIT_DONE = 1
IRQ_COMMIT_REFUSED = 2
IRQ_QUEUE_DROP = 3
IRQ_SATURATION = 4
IRQ_SAFETY_CAP = 5
IRQ_FRAME_HELD = 6
IRQ_INGRESS_ERROR = 7
IRQ_DMA_ERROR = 8
IRQ_DMA_REFUSED = 9
IRQ_DUMP_CUT = 10
IRQ_ECC_CE = 11
IRQ_ECC_UE = 12
IRQ_COUNT = 13
IRQ_BITS = 0x1FFF

# ECC_STATUS BITS
ECC_STATUS_CE = 0
ECC_STATUS_UE = 1
ECC_STATUS_FIRED = 2

# DUMP FORMATS
FORMAT_RAW = 0
FORMAT_PACKED = 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass(frozen=True)
class Profile:
    bin_shift: int = 0
    zoom_shift: int = 0
    zoom: int = 0
    manual: int = 0
    miss_limit: int = 0
    shots: int = 0
    period_cyc: int = 0
    dither_amplitude: int = 0
    dither_enable: int = 0
    channel_mask: int = 0
    spad_on: int = 0
    spad_off: int = 0
    gate_start: int = 0
    gate_end: int = 0
    range_end: int = 0
    tdc_bound: int = 0
    ambient_start: int = 0
    ambient_length: int = 0
    pileup_enable: int = 0
    dead_time: int = 0
    fine_pileup: int = 0
    fine_dead_time: int = 0  # fine bins
    kernel: int = 0
    threshold_k: int = 0
    nms_radius: int = 0
    centroid: int = 0
    dump_interval: int = 0
    spatial: int = 0
    spatial_gate: int = 0  # g, UQ4.4
    weight_centre: int = 0  # UQ4.4
    weight_edge: int = 0
    weight_corner: int = 0
    adapt: int = 0  # OFF, MANUAL or AUTO
    shift_max: int = 0
    conf_high: int = 0  # 1/8 sigma
    int_low: int = 0  # counts of echo 0 before scaling
    int_high: int = 0

    @property
    def min_period(self):
        return self.period_cyc - self.dither_amplitude if self.dither_enable else self.period_cyc

    def words(self):
        return {
            BINNING: self.bin_shift | self.zoom_shift << 4 | self.zoom << 8 | self.manual << 9
            | self.miss_limit << 12,
            SHOTS: self.shots,
            PERIOD: self.period_cyc | self.dither_amplitude << 16 | self.dither_enable << 31,
            CHMASK_LO: self.channel_mask & 0xFFFFFFFF,
            CHMASK_HI: self.channel_mask >> 32,
            SPAD: self.spad_on | self.spad_off << 16,
            GATE: self.gate_start | self.gate_end << 16,
            RANGE: self.range_end | self.tdc_bound << 16,
            AMBIENT: self.ambient_start | self.ambient_length << 16,
            PILEUP: self.pileup_enable | self.dead_time << 8 | self.fine_pileup << 16
            | self.fine_dead_time << 24,
            DETECT: self.kernel | self.threshold_k << 8 | self.nms_radius << 16 | self.centroid << 20,
            DUMP: self.dump_interval,
            SPATIAL: self.spatial | self.spatial_gate << 8,
            WEIGHTS: self.weight_centre | self.weight_edge << 8 | self.weight_corner << 16,
            ADAPT: self.adapt | self.shift_max << 4 | self.conf_high << 8,
            MARKS: self.int_low | self.int_high << 16,
        }

    @staticmethod
    def from_words(words):
        w = words
        return Profile(
            bin_shift=w[BINNING] & 7, zoom_shift=w[BINNING] >> 4 & 3, zoom=w[BINNING] >> 8 & 1,
            manual=w[BINNING] >> 9 & 1, miss_limit=w[BINNING] >> 12 & 15,
            shots=w[SHOTS] & 0xFFFF,
            period_cyc=w[PERIOD] & 0xFFFF, dither_amplitude=w[PERIOD] >> 16 & 0xFF,
            dither_enable=w[PERIOD] >> 31 & 1,
            channel_mask=w[CHMASK_LO] | w[CHMASK_HI] << 32,
            spad_on=w[SPAD] & 0xFFF, spad_off=w[SPAD] >> 16 & 0xFFF,
            gate_start=w[GATE] & 0x3FFF, gate_end=w[GATE] >> 16 & 0x7FFF,
            range_end=w[RANGE] & 0x7FFF, tdc_bound=w[RANGE] >> 16 & 0xFFF,
            ambient_start=w[AMBIENT] & 0x3FF, ambient_length=w[AMBIENT] >> 16 & 0x7FF,
            pileup_enable=w[PILEUP] & 1, dead_time=w[PILEUP] >> 8 & 0xFF,
            fine_pileup=w[PILEUP] >> 16 & 1, fine_dead_time=w[PILEUP] >> 24 & 0xFF,
            kernel=w[DETECT] & 3, threshold_k=w[DETECT] >> 8 & 0xFF, nms_radius=w[DETECT] >> 16 & 7,
            centroid=w[DETECT] >> 20 & 1,
            dump_interval=w[DUMP] & 0xFF,
            spatial=w[SPATIAL] & 1, spatial_gate=w[SPATIAL] >> 8 & 0xFF,
            weight_centre=w[WEIGHTS] & 0xFF, weight_edge=w[WEIGHTS] >> 8 & 0xFF, weight_corner=w[WEIGHTS] >> 16 & 0xFF,
            adapt=w.get(ADAPT, 0) & 3, shift_max=w.get(ADAPT, 0) >> 4 & 7, conf_high=w.get(ADAPT, 0) >> 8 & 0xFF,
            int_low=w.get(MARKS, 0) & 0xFFFF, int_high=w.get(MARKS, 0) >> 16 & 0xFFFF,
        )


def cols_of(field):
    """Grid columns of the MODE COLS field, whose 0 means 8."""
    return 8 if field == 0 else 1 << (field - 1)


def cols_field(cols):
    return {8: 0, 1: 1, 2: 2, 4: 3}[cols]


@dataclass
class Bank:
    mode: int = 0
    cols: int = 0  # MODE COLS field
    profile_a: Profile = field(default_factory=Profile)
    profile_b: Profile = field(default_factory=Profile)
    kernel_meta: tuple = ((1, 0),) * 4  # (length, centre)
    kernel_taps: tuple = ((0,) * 16,) * 4
    offsets: tuple = (0,) * 64
    windows: tuple = (((0, 0), (0, 0)),) * 64  # (valid, start) per window
    cfg_id: int = 0
    shots: tuple = (0,) * 64  # SHOTS table, a shift per channel

    def kernel(self, index):
        length, centre = self.kernel_meta[index]
        return list(self.kernel_taps[index][:length]), length, centre


def profile_runs_zoom(bank, profile, is_b):
    if bank.mode == 1:
        return not is_b
    if bank.mode == 2:
        return bool(profile.zoom)
    return False


def processing_cycles(bank, profile):
    """P of the frame length check. In INTERLEAVE either profile's SPATIAL lengthens both, because a
    frame after a filtered one waits for the filter to drain."""
    spatial = profile.spatial
    if bank.mode == 2:
        spatial = bank.profile_a.spatial or bank.profile_b.spatial
    if not spatial:
        return PROCESSING_CYCLES
    return PROCESSING_CYCLES + (cols_of(bank.cols) + 1) * SPATIAL_CHANNEL_CYCLES


def validate_profile(bank, profile, is_b):
    """Lowest failing reason code of one profile, 0 when it passes."""
    p = profile
    min_period = p.min_period
    codes = []
    if p.gate_start >= p.gate_end or p.gate_end > p.range_end:
        codes.append(GATE_RANGE)
    if p.range_end > (1024 << p.bin_shift):
        codes.append(BINS_MEMORY)
    if p.shots != 0 and p.shots * min_period < processing_cycles(bank, p):
        codes.append(FRAME_SHORT)
    if p.spad_off > SPAD_WINDOW_MAX or p.spad_on >= p.spad_off:
        codes.append(SPAD_LATE)
    if p.spad_off + p.tdc_bound >= min_period or min_period <= 0:
        codes.append(SLOT_SHORT)
    if p.pileup_enable and p.dead_time > 127:
        codes.append(DEAD_TIME)
    if p.shots == 0:
        codes.append(ZERO_SHOTS)
    length, centre = bank.kernel_meta[p.kernel]
    if length == 0 or length > 16 or centre >= length:
        codes.append(KERNEL)
    if profile_runs_zoom(bank, p, is_b) and p.manual:
        span = 512 << p.zoom_shift
        for channel in range(64):
            for valid, start in bank.windows[channel]:
                if valid and start + span > p.range_end:
                    codes.append(ZOOM_WINDOW)
                    break
            if codes and codes[-1] == ZOOM_WINDOW:
                break
    if (bank.mode == 3 or not 1 <= p.nms_radius <= 4 or p.ambient_length == 0
            or p.ambient_start + p.ambient_length > 1024 or p.adapt == 3):
        codes.append(FIELD_RANGE)
    if p.fine_pileup and not 1 <= p.fine_dead_time <= 127:
        codes.append(FINE_DEAD_TIME)
    if p.spatial and not (p.weight_centre or p.weight_edge or p.weight_corner):
        codes.append(SPATIAL_WEIGHTS)
    if p.spatial and p.adapt != ADAPT_OFF:
        codes.append(SPATIAL_ADAPT)
    if p.adapt != ADAPT_OFF and -(-p.shots // (1 << p.shift_max)) < ADAPT_SHOTS_MIN:
        codes.append(ADAPT_SHOTS)
    if p.adapt == ADAPT_AUTO and (p.int_high < 4 * p.int_low or p.conf_high < p.threshold_k):
        codes.append(ADAPT_MARKS)
    return min(codes) if codes else REASON_NONE


def validate(bank):
    """(reason, failing profile) with profile A reported before profile B."""
    reason = validate_profile(bank, bank.profile_a, False)
    if reason:
        return reason, 0
    if bank.mode == 2:
        reason = validate_profile(bank, bank.profile_b, True)
        if reason:
            return reason, 1
    return REASON_NONE, 0


class Shadow:
    """Firmware-visible register file without timing: shadow bank, tables and plain registers."""

    def __init__(self):
        self.regs = {addr: 0 for addr in RW_MASKS}
        for n in range(4):
            self.regs[KERNEL_META + 4 * n] = 1
        self.cal = {table: [0] * size for table, size in CAL_SIZES.items()}
        self.safety_cap = 1024
        self.safety_lock = 0
        self.staging = {stream: {"dims": [[0, 0, 0] for _ in range(4)],
                                 "mods": [[0, 0] for _ in range(4)], "count": 0, "format": FORMAT_RAW}
                        for stream in (0, 1)}

    def access_error(self, addr, data, strobe=0xF):
        if addr not in ALL_REGS or addr in RO_REGS or strobe != 0xF:
            return True
        if addr == SAFETY_CAP:
            cap = data & 0x7FF
            return bool(self.safety_lock) or cap > self.safety_cap
        return False

    def write(self, addr, data):
        """Applies a write with no side effect outside the shadow; returns True on pslverr."""
        if self.access_error(addr, data):
            return True
        if addr in RW_MASKS:
            self.regs[addr] = data & RW_MASKS[addr]
            stream = self.regs[DESC_SEL] & 1
            index = self.regs[DESC_SEL] >> 1 & 3
            stage = self.staging[stream]
            if addr == DIM_OFFSET:
                stage["dims"][index][0] = data
            elif addr == DIM_STRIDE:
                stage["dims"][index][1] = data
            elif addr == DIM_SIZE:
                stage["dims"][index][2] = data & 0xFFFF
            elif addr == MOD_CTRL:
                stage["mods"][index][0] = data & RW_MASKS[MOD_CTRL]
            elif addr == MOD_DISP:
                stage["mods"][index][1] = data
            elif addr == DESC_COUNT:
                stage["count"] = data & 0x77
                # the point stream has no FORMAT
                if stream == 0:
                    stage["format"] = data >> 8 & 1
        elif addr == SAFETY_CAP:
            self.safety_cap = data & 0x7FF
            self.safety_lock = data >> 31 & 1
        elif addr == CAL_DATA:
            table = self.regs[CAL_ADDR] >> 8 & 3
            index = self.regs[CAL_ADDR] & 0xFF
            if table in self.cal:
                size = CAL_SIZES[table]
                self.cal[table][index % size] = data & CAL_MASKS[table]
                self.regs[CAL_ADDR] = table << 8 | (index + 1) % size
        return False

    def read_static(self, addr):
        """Value of a register that only firmware writes change, or None."""
        if addr == ID:
            return ID_VALUE
        if addr in WO_REGS:
            return 0
        if addr == SAFETY_CAP:
            return self.safety_cap | self.safety_lock << 31
        if addr == CAL_DATA:
            table = self.regs[CAL_ADDR] >> 8 & 3
            index = self.regs[CAL_ADDR] & 0xFF
            if table in self.cal:
                return self.cal[table][index % CAL_SIZES[table]]
            return 0
        if addr in (DIM_OFFSET, DIM_STRIDE, DIM_SIZE, MOD_CTRL, MOD_DISP, DESC_COUNT):
            stream = self.regs[DESC_SEL] & 1
            index = self.regs[DESC_SEL] >> 1 & 3
            stage = self.staging[stream]
            return {DIM_OFFSET: stage["dims"][index][0], DIM_STRIDE: stage["dims"][index][1],
                    DIM_SIZE: stage["dims"][index][2], MOD_CTRL: stage["mods"][index][0],
                    MOD_DISP: stage["mods"][index][1],
                    DESC_COUNT: stage["count"] | stage.get("format", FORMAT_RAW) << 8}[addr]
        if addr in RW_MASKS:
            return self.regs[addr]
        return None

    def profile(self, base):
        return Profile.from_words({offset: self.regs[base + offset] for offset in PROFILE_MASKS})

    def bank(self):
        meta = tuple((self.regs[KERNEL_META + 4 * n] & 0x1F, self.regs[KERNEL_META + 4 * n] >> 8 & 0xF)
                     for n in range(4))
        taps = tuple(tuple(signed(self.cal[1][16 * n + t], 8) for t in range(16)) for n in range(4))
        offsets = tuple(signed(value, 16) for value in self.cal[0])
        windows = tuple(tuple((self.cal[2][2 * c + w] >> 31 & 1, self.cal[2][2 * c + w] & 0x3FFF)
                              for w in range(2)) for c in range(64))
        return Bank(mode=self.regs[MODE] & 3, cols=self.regs[MODE] >> 4 & 3, profile_a=self.profile(PROFILE_A),
                    profile_b=self.profile(PROFILE_B), kernel_meta=meta, kernel_taps=taps,
                    offsets=offsets, windows=windows, shots=tuple(self.cal[CAL_SHOTS]))


def next_config_id(last, committed_id, snapshot_ids):
    candidate = last
    for _ in range(256):
        candidate = (candidate + 1) & 0xFF
        if candidate != committed_id and candidate not in snapshot_ids:
            return candidate
    raise RuntimeError("no free configuration ID")
