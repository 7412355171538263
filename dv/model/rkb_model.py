import math
from dataclasses import dataclass

import numpy as np

# register map
REG_CTRL = 0x008
REG_CMD = 0x00C
REG_FRAME_LEN = 0x014
REG_TR_LEAD = 0x024
REG_TR_LAG = 0x028
REG_TGC_DELAY = 0x02C
REG_STATE_LENGTH = 0x030
REG_SOUND_SCALE = 0x034
REG_LENS_DELAY = 0x038
REG_NCO_INC = 0x03C
REG_GROUP_DELAY2 = 0x040
REG_GROUP_DELAY4 = 0x044
REG_GAIN_MAX = 0x04C
REG_PROBE_END0_X = 0x050
REG_PROBE_END0_Z = 0x054
REG_PROBE_END1_X = 0x058
REG_PROBE_END1_Z = 0x05C
REG_DEAD_MASK0 = 0x060
REG_RING_BASE_LO = 0x070
REG_RING_BASE_HI = 0x074
REG_RING_SIZE = 0x078
REG_RING_READ = 0x080
TABLE_ELEMENT = 0x0800
TABLE_WINDOW = 0x1000
TABLE_PATTERN = 0x1400
TABLE_FIR = 0x1800
TABLE_CHANNEL = 0x1900
TABLE_MAP = 0x1C00
TABLE_LINE_WEIGHT = 0x1E00
TABLE_EVENT = 0x4000

CMD_ARM = 0x1
CMD_COMMIT = 0x4

# reset values
SOUND_SCALE_RESET = 14468987
NCO_INC_RESET = 505290270
GROUP_DELAY2_RESET = 208
GROUP_DELAY4_RESET = 200
GAIN_MAX_RESET = 65535

NUM_CHANNELS = 128
WINDOW_TAPS = 64
NCO_PHASE_BITS = 32
ROTATION_PHASE_BITS = 38
MIXER_INDEX_BITS = 12
ROTATION_INDEX_BITS = 12
TRIG_SCALE = 32767
FRAC_STEPS = 64
WINDOW_SPAN = 511
CYCLES_PER_FRAME = 10
CYCLES_PER_SPU = 20
DEPTH_COUNT_MAX = 2048
CROSSING_LATENCY = 3
FRAME_TO_FIFO_LATENCY = 90

# converted geometry words, signed 26 bits of 1/4096 spu
GEO_HELD_BITS = 26

# bounds of the delay geometry (Two-way delay, range of the delay geometry)
ORIGIN_LIMIT = 16384.0
ORIGIN_STEP_UNIT = 2.0 ** -12
DIRECTION_LIMIT = 2.0
DIRECTION_UNIT = 2.0 ** -30
POINT_LIMIT = 16384.0
POINT_UNIT = 2.0 ** -17
ZONE_SLOPE_MAX = 512.0 - 2.0 ** -28
ZONE_END_LIMIT = 2.0 ** 30 - 2.0 ** -24
TRANSMIT_LIMIT = 32768.0
TRANSMIT_UNIT = 2.0 ** -18
RECEIVE_LIMIT = 8192.0 - 2.0 ** -17
DELAY_BITS = 22
TAP_INDEX_BITS = 16
END_OFFSET_LIMIT = 32768.0
END_OFFSET_UNIT = 2.0 ** -24

# a D whose 64 tau lies this close to a half-integer may round either way
DELAY_EITHER_WAY = 2.0 ** -7

# a window index whose 32 (1 + q / a) lies this close to an integer may differ by one
INDEX_EITHER_WAY = 2.0 ** -12
SLOT_LAUNCH_OFFSET = 3
COMPOUND_OUT_OFFSET = 86
PREPARE_CYCLES = 1000
SOFT_TRIGGER_LEAD = 66

MODE_FOCUSED = 0
MODE_PLANE = 1
MODE_DIVERGING = 2

COMPOUND_NONE = 0
COMPOUND_FIRST = 1
COMPOUND_ACCUMULATE = 2
COMPOUND_LAST = 3

# line roles of Compounding, coded as the compound field
ROLE_NONE = COMPOUND_NONE
ROLE_FIRST = COMPOUND_FIRST
ROLE_ACCUMULATE = COMPOUND_ACCUMULATE
ROLE_LAST = COMPOUND_LAST

SLOTS = 16
IMAGE_LINES = 256
LINE_WEIGHTS = 16
LINE_WEIGHT_ONE = 32768
CTRL_RTB_BIT = 29

# what became of a firing's records
OUTCOME_WRITTEN = 0
OUTCOME_ABORTED = 1
OUTCOME_GROUP_INVALID = 2

TRIG_SOFTWARE = 2

RECORD_MAGIC = 0x524B4231
FLAG_COMPOUNDED = 1 << 0
FLAG_ENSEMBLE = 1 << 1


# integer rules
def rnd(x, n):
    if isinstance(x, np.ndarray):
        return (x + (1 << (n - 1))) >> n
    return (int(x) + (1 << (n - 1))) >> n


def sat(x, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, low, high)
    return min(max(int(x), low), high)


def round_away(x):
    x = np.asarray(x, dtype=np.float64)
    return (np.sign(x) * np.floor(np.abs(x) + 0.5)).astype(np.int64)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# constant tables
@dataclass(frozen=True)
class TrigTable:
    """Cosine and sine table addressed by the rounded top bits of a phase word."""
    phase_bits: int
    index_bits: int
    cos: np.ndarray
    sin: np.ndarray

    @staticmethod
    def build(phase_bits, index_bits):
        angle = 2 * np.pi * np.arange(1 << index_bits) / (1 << index_bits)
        return TrigTable(phase_bits, index_bits, round_away(TRIG_SCALE * np.cos(angle)),
                         round_away(TRIG_SCALE * np.sin(angle)))

    @property
    def size(self):
        return 1 << self.index_bits

    def index(self, phase):
        return rnd(phase, self.phase_bits - self.index_bits) % self.size

    def unit(self, phase, table):
        """Cosine and sine of 2 pi phase / 2^phase_bits, from the table scaled by 2^-15 or exact."""
        if table:
            index = self.index(phase)
            return self.cos[index] / 32768.0, self.sin[index] / 32768.0
        angle = 2 * np.pi * (np.asarray(phase, dtype=np.float64) / 2.0 ** self.phase_bits)
        return np.cos(angle), np.sin(angle)


def lagrange_table():
    mu = np.arange(FRAC_STEPS) / FRAC_STEPS
    taps = np.stack([
        -mu * (mu - 1) * (mu - 2) / 6,
        (mu + 1) * (mu - 1) * (mu - 2) / 2,
        -(mu + 1) * mu * (mu - 2) / 2,
        (mu + 1) * mu * (mu - 1) / 6,
    ], axis=1)
    return round_away(16384 * taps)


# one table of 4096 steps, indexed by the 32-bit NCO phase in the mixer and by the
# 38-bit delay phase in the rotation
ROTATION_TRIG = TrigTable.build(ROTATION_PHASE_BITS, ROTATION_INDEX_BITS)
MIXER_TRIG = TrigTable(NCO_PHASE_BITS, MIXER_INDEX_BITS, ROTATION_TRIG.cos, ROTATION_TRIG.sin)
LAGRANGE = lagrange_table()


def nco_phase(cfg, frames):
    return (np.arange(frames, dtype=np.int64) * cfg.nco_inc) % (1 << NCO_PHASE_BITS)


def rotation_phase(cfg, delay, dec):
    return (cfg.nco_inc * delay * dec) % (1 << ROTATION_PHASE_BITS)


# firmware encoding
def mm_word(value_mm):
    return int(round(value_mm * 1024)) & 0xFFFFFFFF


def q15(value):
    return max(-32768, min(32767, int(round(value * 32768))))


def pair16(low, high):
    return (low & 0xFFFF) | ((high & 0xFFFF) << 16)


def sound_scale(c):
    return int(round(2 ** 20 * 21250 / c))


def nco_increment(f0):
    return int(round(2 ** 32 * f0 / 42.5e6))


def hann_window():
    k = np.arange(WINDOW_TAPS)
    return [int(v) for v in round_away(32767 * np.sin(np.pi * (k + 0.5) / WINDOW_TAPS) ** 2)]


def default_fir(dec):
    """Reset bank of the FIR table: a Hamming-windowed sinc of 8 x dec taps cut off at the
    output Nyquist rate, scaled to a sum of 32768 and rounded half up, with the rounding
    residue split over the two centre taps."""
    taps = 8 * dec
    cutoff = 0.5 / dec
    t = np.arange(taps)
    h = 2 * cutoff * np.sinc(2 * cutoff * (t - (taps - 1) / 2))
    h *= 0.54 - 0.46 * np.cos(2 * np.pi * t / (taps - 1))
    scaled = np.floor(h * 32768 / h.sum() + 0.5).astype(np.int64)
    residue = 32768 - int(scaled.sum())
    if residue % 2:
        raise ValueError("dec %d: odd rounding residue %d" % (dec, residue))
    scaled[taps // 2 - 1:taps // 2 + 1] += residue // 2
    return [int(v) for v in scaled]


FIR_DEFAULT = default_fir(2) + default_fir(4)


def design_fir(dec, f0=5e6):
    """Symmetric low-pass of 8 x dec taps in Q1.15 with unit DC gain."""
    from scipy import signal

    taps = 8 * dec
    h = signal.firwin(taps, 0.7 * f0, window=("kaiser", 5.0), fs=42.5e6)
    h = h / h.sum()
    half = round_away(32768 * h[:taps // 2])
    half[-1] += 16384 - half.sum()
    return [int(v) for v in np.concatenate([half, half[::-1]])]


@dataclass
class Probe:
    x_mm: np.ndarray
    z_mm: np.ndarray
    normal_x: np.ndarray
    normal_z: np.ndarray
    dead: np.ndarray
    channel_map: np.ndarray
    lens_delay: int = 0

    @staticmethod
    def linear(count=NUM_CHANNELS, pitch_mm=0.3):
        x = (np.arange(count) - (count - 1) / 2) * pitch_mm
        return Probe(x_mm=x, z_mm=np.zeros(count), normal_x=np.zeros(count),
                     normal_z=np.ones(count), dead=np.zeros(count, dtype=bool),
                     channel_map=np.arange(count))


@dataclass
class EventSpec:
    mode: int = MODE_FOCUSED
    lines: int = 1
    dec: int = 4
    ch128: bool = True
    compound: int = COMPOUND_NONE
    firings: int = 1
    pattern: int = 0
    window: int = 0
    shift: int = 0
    cascade_ref: bool = False
    ensemble: bool = False
    first_sample: int = 0
    depth_count: int = 1
    tx_mm: tuple = (0.0, 0.0)
    steer_deg: float = 0.0
    origin_mm: tuple = (0.0, 0.0)
    origin_step_mm: tuple = (0.0, 0.0)
    direction_deg: float = 0.0
    direction_step_deg: float = 0.0
    start_mm: float = 0.0
    surface_mm: float = 0.0
    tx_ref_mm: float = 0.0
    fnum: float = 1.5
    aperture: tuple = (0, NUM_CHANNELS - 1)
    directivity_cos: float = 0.0
    angle_tag: int = 0
    steer_q15: tuple = None     # raw cos and sin words in place of steer_deg
    rtb: bool = False
    line_base: int = 0
    line_step: int = 0
    angle_extended: bool = False    # angle tag written sign-extended over the whole word 15

    def words(self):
        ctrl = (self.mode & 3) | ((self.lines & 31) << 2) | (int(self.dec == 4) << 7)
        ctrl |= (int(self.ch128) << 8) | ((self.compound & 3) << 9) | ((self.firings & 255) << 11)
        ctrl |= ((self.pattern & 3) << 19) | ((self.window & 3) << 21) | ((self.shift & 15) << 23)
        ctrl |= (int(self.cascade_ref) << 27) | (int(self.ensemble) << 28) | (int(self.rtb) << CTRL_RTB_BIT)
        steer = math.radians(self.steer_deg)
        direction = math.radians(self.direction_deg)
        step = math.radians(self.direction_step_deg)
        fnum_word = int(round(self.fnum * 16))
        return [
            ctrl,
            (self.first_sample & 0xFFFF) | ((self.depth_count & 0xFFF) << 16),
            mm_word(self.tx_mm[0]),
            mm_word(self.tx_mm[1]),
            pair16(*(self.steer_q15 or (q15(math.cos(steer)), q15(math.sin(steer))))),
            mm_word(self.origin_mm[0]),
            mm_word(self.origin_mm[1]),
            pair16(int(round(self.origin_step_mm[1] * 1024)), int(round(self.origin_step_mm[0] * 1024))),
            pair16(q15(math.cos(direction)), q15(math.sin(direction))),
            pair16(q15(math.cos(step)), q15(math.sin(step))),
            mm_word(self.start_mm),
            mm_word(self.surface_mm),
            mm_word(self.tx_ref_mm),
            (fnum_word & 0xFF) | ((self.aperture[0] & 0x7F) << 8) | ((self.aperture[1] & 0x7F) << 16),
            q15(self.directivity_cos) & 0xFFFF,
            self.angle_word(),
        ]

    def angle_word(self):
        if self.angle_extended:
            return self.angle_tag & 0xFFFFFFFF
        return (self.angle_tag & 0xFFFF) | ((self.line_base & 0xFF) << 16) | ((self.line_step & 31) << 24)


class Setup:
    """APB write list and the register image it leaves behind."""

    def __init__(self):
        self.writes = []

    def write(self, addr, data):
        self.writes.append((addr & 0xFFFF, data & 0xFFFFFFFF))

    def probe_load(self, probe):
        for e in range(NUM_CHANNELS):
            base = TABLE_ELEMENT + 16 * e
            self.write(base, mm_word(probe.x_mm[e]))
            self.write(base + 4, mm_word(probe.z_mm[e]))
            self.write(base + 8, pair16(q15(probe.normal_x[e]), q15(probe.normal_z[e])))
        for w in range(NUM_CHANNELS // 32):
            mask = sum(1 << b for b in range(32) if probe.dead[32 * w + b])
            self.write(REG_DEAD_MASK0 + 4 * w, mask)
        self.write(REG_LENS_DELAY, probe.lens_delay)
        for c in range(NUM_CHANNELS):
            self.write(TABLE_MAP + 4 * c, int(probe.channel_map[c]))

    def window_load(self, window, taps):
        for k, value in enumerate(taps):
            self.write(TABLE_WINDOW + 256 * window + 4 * k, value)

    def pattern_load(self, pattern, states):
        for s, value in enumerate(states):
            self.write(TABLE_PATTERN + 256 * pattern + 4 * s, value)

    def fir_load(self, h2, h4):
        for t, value in enumerate(list(h2) + list(h4)):
            self.write(TABLE_FIR + 4 * t, value & 0xFFFF)

    def channel_load(self, offsets, gains):
        for c in range(NUM_CHANNELS):
            self.write(TABLE_CHANNEL + 4 * c, (int(offsets[c]) & 0x3FFF) | (int(gains[c]) << 16))

    def seq_event(self, index, words, write_ctrl=True):
        for k, value in enumerate(words):
            if k == 0 and not write_ctrl:
                continue
            self.write(TABLE_EVENT + 64 * index + 4 * k, value)

    def line_weight_load(self, weights):
        for line, value in enumerate(weights):
            self.write(TABLE_LINE_WEIGHT + 4 * line, value)

    def ring_setup(self, base, size):
        self.write(REG_RING_BASE_LO, base & 0xFFFFF000)
        self.write(REG_RING_BASE_HI, (base >> 32) & 0xFF)
        self.write(REG_RING_SIZE, size)
        self.write(REG_RING_READ, 0)

    def seq_commit(self):
        self.write(REG_CMD, CMD_COMMIT)

    def trig_arm(self, source):
        self.write(REG_CTRL, source & 3)
        self.write(REG_CMD, CMD_ARM)


def clamp_depth_count(field):
    """Depth count of the TIMING word as every unit takes it, 0 as 1 and above 2048 as 2048."""
    return min(max(int(field), 1), DEPTH_COUNT_MAX)


@dataclass
class Event:
    index: int
    words: list
    mode: int = 0
    lines: int = 1
    dec: int = 4
    ch128: bool = True
    compound: int = 0
    firings: int = 1
    pattern: int = 0
    window: int = 0
    shift: int = 0
    cascade_ref: bool = False
    ensemble: bool = False
    first_sample: int = 0
    depth_count: int = 1
    rtb: bool = False
    line_base: int = 0
    line_step: int = 0

    @staticmethod
    def decode(index, words):
        ctrl = words[0]
        rtb = bool((ctrl >> CTRL_RTB_BIT) & 1)
        return Event(
            index=index, words=list(words), mode=ctrl & 3, lines=(ctrl >> 2) & 31,
            dec=4 if (ctrl >> 7) & 1 else 2, ch128=bool((ctrl >> 8) & 1),
            compound=(ctrl >> 9) & 3, firings=max(1, (ctrl >> 11) & 255),
            pattern=(ctrl >> 19) & 3, window=(ctrl >> 21) & 3, shift=(ctrl >> 23) & 15,
            cascade_ref=bool((ctrl >> 27) & 1), ensemble=bool((ctrl >> 28) & 1),
            first_sample=words[1] & 0xFFFF, depth_count=clamp_depth_count((words[1] >> 16) & 0xFFF),
            rtb=rtb, line_base=(words[15] >> 16) & 0xFF if rtb else 0,
            line_step=(words[15] >> 24) & 31 if rtb else 0)

    def word(self, k, bits=32, low=0, is_signed=True):
        value = (self.words[k] >> low) & ((1 << bits) - 1)
        return signed(value, bits) if is_signed else value

    @property
    def channels(self):
        return NUM_CHANNELS if self.ch128 else NUM_CHANNELS // 2

    @property
    def flags(self):
        flags = 0
        if self.compound == COMPOUND_LAST:
            flags |= FLAG_COMPOUNDED
        if self.ensemble:
            flags |= FLAG_ENSEMBLE
        return flags


class Config:
    """Programmed state decoded from the APB writes, geometry in spu as float64."""

    def __init__(self, writes):
        regs = {}
        for addr, data in writes:
            regs[addr] = data
        self.regs = regs

        def reg(addr, reset=0):
            return regs.get(addr, reset)

        self.sound_scale = reg(REG_SOUND_SCALE, SOUND_SCALE_RESET) & 0x1FFFFFF
        self.lens_delay = reg(REG_LENS_DELAY) & 0xFFFF
        self.nco_inc = reg(REG_NCO_INC, NCO_INC_RESET)
        self.group_delay = {2: reg(REG_GROUP_DELAY2, GROUP_DELAY2_RESET) & 0xFFF,
                            4: reg(REG_GROUP_DELAY4, GROUP_DELAY4_RESET) & 0xFFF}
        self.gain_max = reg(REG_GAIN_MAX, GAIN_MAX_RESET) & 0xFFFF

        # probe
        x = np.array([signed(reg(TABLE_ELEMENT + 16 * e), 32) for e in range(NUM_CHANNELS)])
        z = np.array([signed(reg(TABLE_ELEMENT + 16 * e + 4), 32) for e in range(NUM_CHANNELS)])
        normal = [reg(TABLE_ELEMENT + 16 * e + 8) for e in range(NUM_CHANNELS)]
        self.element = np.stack([self.spu(x), self.spu(z)], axis=1)
        self.normal = np.array([[signed(n, 16), signed(n >> 16, 16)] for n in normal]) / 32768.0
        self.dead = np.array([(reg(REG_DEAD_MASK0 + 4 * (e // 32)) >> (e % 32)) & 1
                              for e in range(NUM_CHANNELS)], dtype=bool)
        self.channel_map = np.array([reg(TABLE_MAP + 4 * c, c) & 0x7F for c in range(NUM_CHANNELS)])
        self.probe_end = np.array([
            [self.spu(signed(reg(REG_PROBE_END0_X), 32)), self.spu(signed(reg(REG_PROBE_END0_Z), 32))],
            [self.spu(signed(reg(REG_PROBE_END1_X), 32)), self.spu(signed(reg(REG_PROBE_END1_Z), 32))]])
        self.lens = self.lens_delay / 16 * 0.02125

        # tables
        self.window = np.array([[min(reg(TABLE_WINDOW + 256 * w + 4 * k) & 0xFFFF, 32767)
                                 for k in range(WINDOW_TAPS)]
                                for w in range(4)], dtype=np.int64)
        fir = [signed(reg(TABLE_FIR + 4 * t, FIR_DEFAULT[t]), 16) for t in range(48)]
        self.fir = {2: np.array(fir[:16], dtype=np.int64), 4: np.array(fir[16:], dtype=np.int64)}
        channel = [reg(TABLE_CHANNEL + 4 * c, 16384 << 16) for c in range(NUM_CHANNELS)]
        self.offset = np.array([signed(w, 14) for w in channel], dtype=np.int64)
        self.gain = np.array([(w >> 16) & 0xFFFF for w in channel], dtype=np.int64)
        self.line_weight = np.array([min(reg(TABLE_LINE_WEIGHT + 4 * l, LINE_WEIGHT_ONE) & 0xFFFF,
                                         LINE_WEIGHT_ONE) for l in range(LINE_WEIGHTS)], dtype=np.int64)

        # event table, shadow bank as committed
        self.frame_len = min(reg(REG_FRAME_LEN) & 0x1FF, 256)
        self.events = []
        for n in range(self.frame_len):
            words = [reg(TABLE_EVENT + 64 * n + 4 * k) for k in range(16)]
            self.events.append(Event.decode(n, words))

    def convert(self, value):
        """g(v) in 1/4096 spu."""
        return rnd(np.asarray(value, dtype=np.int64) * self.sound_scale, 18)

    def spu(self, value):
        """Converted position in spu, g(v) / 4096 with g held in the signed 26-bit range."""
        return sat(self.convert(value), GEO_HELD_BITS) / 4096.0


@dataclass
class Geometry:
    """Index rules of one event firing."""
    delay: np.ndarray        # D, (lines, depths, channels)
    weight: np.ndarray       # applied weight after every rule
    weight_raw: np.ndarray   # weight before the window test
    out_of_window: np.ndarray
    base: np.ndarray         # first tap index i
    frac: np.ndarray         # f of mu = f / 64
    phase: np.ndarray        # rotation table index k
    rotation: np.ndarray     # 38-bit rotation phase before the table index
    gain: np.ndarray         # (lines, depths)
    ranges: np.ndarray       # r_j in spu
    origins: np.ndarray
    directions: np.ndarray
    firing: np.ndarray       # t_e per channel, -1 if not firing
    firing_exact: np.ndarray
    tc: int = 0
    scaled: np.ndarray = None       # 64 tau before the rounding to D
    either: np.ndarray = None       # live taps whose D may round the other way
    other_base: np.ndarray = None   # tap fields of the other rounding
    other_frac: np.ndarray = None
    other_phase: np.ndarray = None
    other_rotation: np.ndarray = None
    other_weight: np.ndarray = None     # applied weight of the other rounding
    window_change: np.ndarray = None    # marked taps whose window test the other rounding changes
    group_delay: int = 0
    rotation_step: float = 0.0      # rotation turns per unit of D
    gain_exact: np.ndarray = None   # float gain of an RTB event, g w_l / 32768
    index_either: np.ndarray = None     # taps whose window index may take its neighbour
    index_weight: np.ndarray = None     # applied weight of the neighbouring index


def firing_elements(cfg, ev):
    first = ev.word(13, 7, 8, False)
    last = ev.word(13, 7, 16, False)
    fires = np.zeros(NUM_CHANNELS, dtype=bool)
    for c in range(ev.channels):
        e = cfg.channel_map[c]
        if first <= e <= last and not cfg.dead[e]:
            fires[e] = True
    return fires


FIRING_TIME_MAX = 65535


def held_spu(cfg, value):
    return float(cfg.spu(value))


def hold(x, low, high):
    return np.clip(x, low, high)


def transmit_setup(cfg, ev):
    """Reference distance and per-element firing times of an event."""
    fires = firing_elements(cfg, ev)
    pos = cfg.element
    tx = np.array([held_spu(cfg, ev.word(2)), held_spu(cfg, ev.word(3))])
    steer = np.array([ev.word(4, 16, 16), ev.word(4, 16, 0)]) / 32768.0
    if ev.mode == MODE_FOCUSED:
        distance = np.hypot(*(pos - tx).T)
        reference = distance[fires].max()
        exact = 20 * (reference - distance)
    elif ev.mode == MODE_PLANE:
        projection = pos @ steer
        reference = projection[fires].min()
        exact = 20 * (projection - reference)
    else:
        distance = np.hypot(*(pos - tx).T)
        reference = distance[fires].min()
        exact = 20 * (distance - reference)
    if ev.cascade_ref:
        cascade = held_spu(cfg, ev.word(12))
        exact = exact + 20 * (cascade - reference) * (1 if ev.mode == MODE_FOCUSED else -1)

    # firing times held between 0 and 65535 cycles
    rounded = np.clip(np.floor(exact + 0.5), 0, FIRING_TIME_MAX)
    element_time = np.where(fires, rounded, -1).astype(np.int64)
    channel_time = np.full(NUM_CHANNELS, -1, dtype=np.int64)
    channel_exact = np.full(NUM_CHANNELS, np.nan)
    for c in range(ev.channels):
        e = cfg.channel_map[c]
        if fires[e]:
            channel_time[c] = element_time[e]
            channel_exact[c] = exact[e]
    if ev.cascade_ref:
        reference = cascade
    return dict(fires=fires, reference=reference, tx=tx, steer=steer,
                firing=channel_time, firing_exact=channel_exact, element_time=element_time)


def line_geometry(cfg, ev):
    lines = ev.lines
    origin0 = np.array([cfg.spu(ev.word(5)), cfg.spu(ev.word(6))])
    step = np.array([cfg.spu(ev.word(7, 16, 16)), cfg.spu(ev.word(7, 16, 0))])
    u = np.array([ev.word(8, 16, 16), ev.word(8, 16, 0)]) / 32768.0
    step_cos = ev.word(9, 16, 0) / 32768.0
    step_sin = ev.word(9, 16, 16) / 32768.0

    # each line starts from the held origin and direction of the line before
    origins = []
    directions = []
    origin = origin0
    for l in range(lines):
        origins.append(origin)
        directions.append(u.copy())
        origin = hold(origin + step, -ORIGIN_LIMIT, ORIGIN_LIMIT - ORIGIN_STEP_UNIT)
        u = hold(np.array([u[0] * step_cos + u[1] * step_sin, u[1] * step_cos - u[0] * step_sin]),
                 -DIRECTION_LIMIT, DIRECTION_LIMIT - DIRECTION_UNIT)
    return np.array(origins), np.array(directions)


def cross(a, b):
    return a[..., 0] * b[..., 1] - a[..., 1] * b[..., 0]


def focus_offset(focus, origin):
    """F - o_l of a line, each coordinate held as the sign and the focal zone take it."""
    return hold(focus - origin, -ORIGIN_LIMIT, ORIGIN_LIMIT - ORIGIN_STEP_UNIT)


def zone_ends(cfg, tx, origin, u):
    """Ranges r_A and r_B of a line's focal zone, held, None where a denominator is zero."""
    fires = np.nonzero(tx["fires"])[0]
    focus = tx["tx"]
    offset = focus_offset(focus, origin)
    ends = []
    for element in (fires[0], fires[-1]):
        edge = cfg.element[element] - focus
        den = cross(edge, u)
        if den == 0:
            return None
        ends.append(hold(cross(edge, offset) / den, -ZONE_END_LIMIT, ZONE_END_LIMIT))
    return ends


def transmit_distance(cfg, ev, tx, points, origins, directions, ranges):
    """d_tx in spu for points (lines, depths, 2)."""
    reference = tx["reference"]
    if ev.mode == MODE_PLANE:
        # the value at r_0 is held before the steps along the line are added to it
        steer = tx["steer"]
        start = (origins + ranges[0] * directions) @ steer - reference + 2 * cfg.lens
        excess = hold(start, -TRANSMIT_LIMIT, TRANSMIT_LIMIT - TRANSMIT_UNIT) - start
        return points @ steer - reference + excess[:, None]

    # the distance takes p held, the sign of the focused branch p itself
    def distance(p, source):
        rel = hold(p, -POINT_LIMIT, POINT_LIMIT - POINT_UNIT) - source
        return np.hypot(rel[..., 0], rel[..., 1])

    if ev.mode == MODE_DIVERGING:
        return distance(points, tx["tx"]) - reference

    focus = tx["tx"]

    # the sign takes p - F as r u - (F - o_l) with the offset held, which moves it by
    # the part of the offset beyond its bounds
    def outside(p, u, moved):
        sign = np.where(((p - focus - moved) * u).sum(-1) < 0, -1.0, 1.0)
        return reference + sign * distance(p, focus)

    # the end values are taken at e = F + r u_l - w with w held, off the line by the part
    # of w beyond its bounds, and |e - F| without the point hold
    def end_value(e, u):
        rel = e - focus
        sign = -1.0 if rel @ u < 0 else 1.0
        return reference + sign * min(np.hypot(rel[0], rel[1]), ZONE_END_LIMIT)

    moved = np.array([focus_offset(focus, o) - (focus - o) for o in origins])
    d = outside(points, directions[:, None, :], moved[:, None, :])

    # focal zone between the rays from F through the aperture ends
    for l in range(len(origins)):
        u = directions[l]
        ends = zone_ends(cfg, tx, origins[l], u)
        if ends is None:
            continue
        low, high = min(ends), max(ends)
        inside = (ranges >= low) & (ranges <= high)
        if not inside.any() or high == low:
            continue
        d_low = end_value(origins[l] + low * u - moved[l], u)
        d_high = end_value(origins[l] + high * u - moved[l], u)
        slope = (d_high - d_low) / (high - low)
        if slope <= ZONE_SLOPE_MAX:
            d[l, inside] = d_low + slope * (ranges[inside] - low)
        elif abs(high - ranges[0]) < abs(low - ranges[0]):
            d[l, inside] = d_high + ZONE_SLOPE_MAX * (ranges[inside] - high)
        else:
            d[l, inside] = d_low + ZONE_SLOPE_MAX * (ranges[inside] - low)
    return d


def window_index(q, a):
    with np.errstate(divide="ignore", invalid="ignore"):
        return np.floor(32 * (1 + q / a))


def geometry(cfg, ev, tc, first_sample=None):
    """Delays, taps, weights and gains of one firing."""
    if first_sample is None:
        first_sample = ev.first_sample
    tx = transmit_setup(cfg, ev)
    origins, directions = line_geometry(cfg, ev)
    dec = ev.dec
    count = ev.depth_count
    r0 = cfg.spu(ev.word(10, 32, 0, False))
    rs = cfg.spu(ev.word(11, 32, 0, False))
    ranges = r0 + np.arange(count) * dec / 4
    points = origins[:, None, :] + ranges[None, :, None] * directions[:, None, :]

    d_tx = transmit_distance(cfg, ev, tx, points, origins, directions, ranges)
    pos = cfg.element[cfg.channel_map]
    rel = points[:, :, None, :] - pos[None, None, :, :]
    d_rx = np.hypot(rel[..., 0], rel[..., 1])
    held_rel = hold(rel, -RECEIVE_LIMIT, RECEIVE_LIMIT)
    transmit = hold(d_tx + 2 * cfg.lens, -TRANSMIT_LIMIT, TRANSMIT_LIMIT - TRANSMIT_UNIT)
    tau = (transmit[..., None] + np.hypot(held_rel[..., 0], held_rel[..., 1])) * 2 / dec - tc / (10 * dec)
    scaled = 64 * tau
    delay = hold_delay(np.floor(scaled + 0.5).astype(np.int64))
    base, frac, rotation, phase = tap_fields(cfg, delay, dec)

    # apodization
    table = cfg.window[ev.window]
    fnum = ev.word(13, 8, 0, False) / 16
    half_width = (ranges - rs) / (2 * fnum)
    cos_l = directions[:, 1][:, None]
    sin_l = directions[:, 0][:, None]
    q = (pos[None, :, 0] - origins[:, 0, None]) * cos_l - (pos[None, :, 1] - origins[:, 1, None]) * sin_l
    k = window_index(q[:, None, :], half_width[None, :, None])
    valid = (ranges > rs)[None, :, None] & (k >= 0) & (k <= 63)
    weight = np.where(valid, table[np.clip(np.nan_to_num(k), 0, 63).astype(np.int64)], 0)
    element = cfg.channel_map
    weight[:, :, cfg.dead[element]] = 0
    cutoff = ev.word(14, 16, 0, False) / 32768.0
    normal = cfg.normal[element]
    facing = (rel * normal[None, None, :, :]).sum(-1)
    weight[facing < cutoff * d_rx] = 0
    weight[:, :, ev.channels:] = 0

    depth = first_sample + np.arange(count)
    out_of_window = outside_window(base, depth)
    applied = np.where(out_of_window, 0, weight)

    # window indices that may take the neighbour across an integer, each with the weight
    # that the neighbour gives after the other rules
    with np.errstate(divide="ignore", invalid="ignore"):
        index = 32 * (1 + q[:, None, :] / half_width[None, :, None])
    nearest = np.round(np.nan_to_num(index))
    near = (ranges > rs)[None, :, None] & (np.abs(np.nan_to_num(index) - nearest) <= INDEX_EITHER_WAY)
    neighbour = np.where(np.floor(np.nan_to_num(index)) == nearest, nearest - 1, nearest)
    kept = (weight != 0) | ~valid
    kept &= ~cfg.dead[element][None, None, :] & ~(facing < cutoff * d_rx)
    kept[:, :, ev.channels:] = False
    index_weight = np.where(kept & (neighbour >= 0) & (neighbour <= 63),
                            table[np.clip(neighbour, 0, 63).astype(np.int64)], 0)
    index_weight = np.where(out_of_window, 0, index_weight)
    index_either = near & (index_weight != applied)

    # edge renormalization
    ends = ((cfg.probe_end[:, 0][None, :] - origins[:, 0, None]) * cos_l
            - (cfg.probe_end[:, 1][None, :] - origins[:, 1, None]) * sin_l)
    ends = hold(ends, -END_OFFSET_LIMIT, END_OFFSET_LIMIT - END_OFFSET_UNIT)
    q_low = ends.min(axis=1)[:, None]
    q_high = ends.max(axis=1)[:, None]
    k_low = np.maximum(0, window_index(q_low, half_width[None, :]))
    k_high = np.minimum(63, window_index(q_high, half_width[None, :]))
    prefix = np.concatenate([[0], np.cumsum(table)])
    total = int(prefix[-1])
    gain = np.full((len(origins), count), 16384, dtype=np.int64)
    for l in range(len(origins)):
        for j in range(count):
            if ranges[j] <= rs:
                continue
            lo, hi = k_low[l, j], k_high[l, j]
            if lo == 0 and hi == 63:
                continue
            if lo > hi:
                continue
            inside = int(prefix[int(hi) + 1] - prefix[int(lo)])
            if inside == 0:
                continue
            gain[l, j] = min(16384 * total // inside, cfg.gain_max)

    # line weights of an RTB event, the float path takes them unrounded
    gain_exact = None
    if ev.rtb:
        weight_line = cfg.line_weight[:len(origins)][:, None]
        gain_exact = gain * (weight_line / float(LINE_WEIGHT_ONE))
        gain = rnd(gain * weight_line, 15)

    # taps that may take the other rounding, one unit toward 64 tau's other neighbour. A
    # live tap is marked even where it is out of the window, because the other tap set may
    # lie on the other side of the window edge, and it takes that set's own window test.
    either = (weight != 0) & (np.abs(scaled - np.floor(scaled) - 0.5) <= DELAY_EITHER_WAY)
    other = hold_delay(np.where(scaled >= delay, delay + 1, delay - 1))
    other_base, other_frac, other_rotation, other_phase = tap_fields(cfg, other, dec)
    other_out = outside_window(other_base, depth)
    other_weight = np.where(other_out, 0, weight)
    window_change = either & (other_out != out_of_window)

    # the window test takes the tap index before it is held
    base = hold_index(base)
    other_base = hold_index(other_base)

    return Geometry(delay=delay, weight=applied, weight_raw=weight, out_of_window=out_of_window,
                    base=base, frac=frac, phase=phase, rotation=rotation, gain=gain, ranges=ranges,
                    origins=origins, directions=directions, firing=tx["firing"],
                    firing_exact=tx["firing_exact"], tc=tc, scaled=scaled, either=either,
                    other_base=other_base, other_frac=other_frac, other_phase=other_phase,
                    other_rotation=other_rotation, other_weight=other_weight,
                    window_change=window_change, group_delay=cfg.group_delay[dec],
                    rotation_step=cfg.nco_inc * dec / 2.0 ** ROTATION_PHASE_BITS, gain_exact=gain_exact,
                    index_either=index_either, index_weight=index_weight)


def outside_window(base, depth):
    """Window test of tap sets at first tap base for due samples depth."""
    return (base < depth[None, :, None] - WINDOW_SPAN) | (base + 3 > depth[None, :, None])


def window_counts(geo):
    """Live taps out of the window, as OOW_COUNT counts them, and the marked taps whose
    window test the other rounding changes, each of which may move the count by one."""
    return (int(np.sum(geo.out_of_window & (geo.weight_raw != 0))),
            int(np.sum(geo.window_change)))


def hold_delay(delay):
    return hold(delay, -(1 << (DELAY_BITS - 1)), (1 << (DELAY_BITS - 1)) - 1)


def hold_index(base):
    return hold(base, -(1 << (TAP_INDEX_BITS - 1)), (1 << (TAP_INDEX_BITS - 1)) - 1)


def tap_fields(cfg, delay, dec):
    """First tap, fraction, rotation word and rotation index of delays D."""
    read = delay + cfg.group_delay[dec]
    rotation = rotation_phase(cfg, delay, dec)
    return (read >> 6) - 1, read & 63, rotation, ROTATION_TRIG.index(rotation)


def first_sample(cfg, ev, tc=-2):
    """Smallest d_0 that holds every live tap for any D within one unit of 64 tau."""
    geo = geometry(cfg, ev, tc, first_sample=0)
    live = geo.weight_raw != 0
    newest = ((geo.delay + 1 + cfg.group_delay[ev.dec]) >> 6) + 2
    need = np.where(live, newest, -(1 << 40)) - np.arange(ev.depth_count)[None, :, None]
    return max(0, int(need.max()))


# datapath
def ingress(cfg, raw, exact):
    s = raw.astype(np.int64) - cfg.offset[:, None]
    if exact:
        return s * (cfg.gain[:, None] / 16384.0)
    return sat(rnd(s * cfg.gain[:, None], 14), 16)


def demodulate(cfg, x, dec, samples, exact, table=False):
    """IQ samples 0 .. samples - 1 of every channel from frames since sample 0.

    The float path mixes with the exact NCO phase, or with the integer table if table is set.
    """
    taps = cfg.fir[dec]
    phase = nco_phase(cfg, x.shape[1])
    if exact:
        c, s = MIXER_TRIG.unit(phase, table)
        m_i = x * c
        m_q = -x * s
    else:
        index = MIXER_TRIG.index(phase)
        c, s = MIXER_TRIG.cos[index], MIXER_TRIG.sin[index]
        m_i = sat(rnd(x * c, 15), 16)
        m_q = sat(rnd(-x * s, 15), 16)

    # polyphase sum, history cleared at sample 0
    length = len(taps)
    pad = np.zeros((x.shape[0], length), dtype=m_i.dtype)
    m_i = np.concatenate([pad, m_i], axis=1)
    m_q = np.concatenate([pad, m_q], axis=1)
    k = np.arange(samples)
    pick = length + dec * k[:, None] + dec - 1 - np.arange(length)[None, :]
    if pick.max() >= m_i.shape[1]:
        raise ValueError("not enough frames for %d IQ samples" % samples)
    if exact:
        y_i = (m_i[:, pick] * taps).sum(-1) / 32768.0
        y_q = (m_q[:, pick] * taps).sum(-1) / 32768.0
        return y_i + 1j * y_q
    y_i = sat(rnd((m_i[:, pick] * taps).sum(-1), 15), 16)
    y_q = sat(rnd((m_q[:, pick] * taps).sum(-1), 15), 16)
    return y_i, y_q


def gather(data, base, samples, channel=None):
    index = base[..., None] + np.arange(4)
    ok = (index >= 0) & (index < samples)
    if channel is None:
        channel = np.broadcast_to(np.arange(base.shape[-1])[:, None], index.shape)
    else:
        channel = np.broadcast_to(channel[..., None], index.shape)
    return np.where(ok, data[channel, np.clip(index, 0, samples - 1)], 0)


def lane_outputs(iq, base, frac, phase, weight, channel=None):
    """Bit-exact lane outputs v, I and Q, of taps at base, frac and rotation index phase."""
    coef = LAGRANGE[frac]
    c, s = ROTATION_TRIG.cos[phase], ROTATION_TRIG.sin[phase]
    y_i, y_q = iq
    i_interp = sat(rnd((gather(y_i, base, y_i.shape[1], channel) * coef).sum(-1), 14), 16)
    q_interp = sat(rnd((gather(y_q, base, y_q.shape[1], channel) * coef).sum(-1), 14), 16)
    z_i = sat(rnd(i_interp * c - q_interp * s, 15), 16)
    z_q = sat(rnd(i_interp * s + q_interp * c, 15), 16)
    return rnd(z_i * weight, 13), rnd(z_q * weight, 13)


def exact_lanes(geo, line, iq, tables):
    """Float64 lane outputs z w / 2^13 of one line, with exact delays if tables names delay."""
    if "delay" in tables:
        # read position and rotation from 64 tau itself, Lagrange weights at the exact fraction
        read = geo.scaled[line] + geo.group_delay
        base = np.floor(read / 64).astype(np.int64) - 1
        mu = read / 64 - np.floor(read / 64)
        coef = np.stack([-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                         -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6], axis=-1)
        turns = geo.rotation[line] / 2.0 ** ROTATION_PHASE_BITS + (
            (geo.scaled[line] - geo.delay[line]) * geo.rotation_step)
        c, s = np.cos(2 * np.pi * turns), np.sin(2 * np.pi * turns)
        y = (gather(iq, base, iq.shape[1]) * coef).sum(-1)
    else:
        c, s = ROTATION_TRIG.unit(geo.rotation[line], "rotation" in tables)
        y = (gather(iq, geo.base[line], iq.shape[1]) * LAGRANGE[geo.frac[line]]).sum(-1) / 16384.0
    z = y * (c + 1j * s)
    return z * geo.weight[line] / 8192.0


def line_gain(geo, line, exact):
    """Gain of one line, the unrounded weighted gain on the float path of an RTB event."""
    if exact and geo.gain_exact is not None:
        return geo.gain_exact[line]
    return geo.gain[line]


def beamform_line(geo, line, shift, iq, exact, tables=()):
    """Samples of one line before compounding."""
    gain = line_gain(geo, line, exact)
    if exact:
        total = exact_lanes(geo, line, iq, tables).sum(-1)
        return total * gain / 2.0 ** (14 + shift)
    v_i, v_q = lane_outputs(iq, geo.base[line], geo.frac[line], geo.phase[line], geo.weight[line])
    out_i = sat(rnd(v_i.sum(-1) * gain, 14 + shift), 24)
    out_q = sat(rnd(v_q.sum(-1) * gain, 14 + shift), 24)
    return np.stack([out_i, out_q], axis=1)


def beamform(geo, shift, iq, exact, tables=()):
    return np.stack([beamform_line(geo, l, shift, iq, exact, tables)
                     for l in range(geo.base.shape[0])])


def delay_spread(geo, line, iq):
    """Largest change of the raw sum, I and Q per depth, that the other rounding of the
    marked taps can make, and the count of marked taps per depth. Each rounding takes the
    weight that its own tap set's window test leaves."""
    depth, channel = np.nonzero(geo.either[line])
    spread = np.zeros((geo.either.shape[1], 2), dtype=np.int64)
    if len(depth) == 0:
        return spread, np.zeros(geo.either.shape[1], dtype=np.int64)
    now = lane_outputs(iq, geo.base[line][depth, channel], geo.frac[line][depth, channel],
                       geo.phase[line][depth, channel], geo.weight[line][depth, channel], channel)
    other = lane_outputs(iq, geo.other_base[line][depth, channel], geo.other_frac[line][depth, channel],
                         geo.other_phase[line][depth, channel], geo.other_weight[line][depth, channel],
                         channel)
    for part in range(2):
        np.add.at(spread[:, part], depth, np.abs(other[part] - now[part]))
    return spread, np.bincount(depth, minlength=geo.either.shape[1])


def index_spread(geo, line, iq):
    """Largest change of the raw sum, I and Q per depth, that a window index taking its
    neighbour can make at the taps that index_either marks, and their count per depth. A tap
    whose D may also round either way takes the larger change of its two tap sets."""
    depth, channel = np.nonzero(geo.index_either[line])
    spread = np.zeros((geo.index_either.shape[1], 2), dtype=np.int64)
    if len(depth) == 0:
        return spread, np.zeros(geo.index_either.shape[1], dtype=np.int64)
    at = (depth, channel)
    fields = (geo.base[line][at], geo.frac[line][at], geo.phase[line][at])
    now = lane_outputs(iq, *fields, geo.weight[line][at], channel)
    moved = lane_outputs(iq, *fields, geo.index_weight[line][at], channel)
    change = [np.abs(moved[part] - now[part]) for part in range(2)]
    both = geo.either[line][at]
    if both.any():
        other = (geo.other_base[line][at], geo.other_frac[line][at], geo.other_phase[line][at])
        other_weight = geo.other_weight[line][at]
        other_now = lane_outputs(iq, *other, other_weight, channel)
        other_moved = lane_outputs(iq, *other, np.where(other_weight != 0, geo.index_weight[line][at], 0), channel)
        for part in range(2):
            change[part] = np.where(both, np.maximum(change[part], np.abs(other_moved[part] - other_now[part])),
                                    change[part])
    for part in range(2):
        np.add.at(spread[:, part], depth, change[part])
    return spread, np.bincount(depth, minlength=geo.index_either.shape[1])


def output_tolerance(spread, gain, shift):
    """Bound on the change of sat_24(rnd(S g, 14 + shift)) for a change of S up to spread."""
    scaled = (spread * gain[:, None]) >> (14 + shift)
    return np.where(spread > 0, scaled + 1, 0)


@dataclass
class Firing:
    """One event firing on the receive timeline."""
    event: Event
    firing: int
    pulse: int          # P, core cycles from c0 to the first pulse
    sample0: int        # frame index of sample 0
    tc: int

    @staticmethod
    def place(event, firing, pulse):
        # frame f enters at c0 + 10 f + 2, sample 0 is the first entry after the pulse
        sample0 = (pulse - 2) // CYCLES_PER_FRAME + 1
        tc = CYCLES_PER_FRAME * sample0 + 2 - CROSSING_LATENCY - pulse
        return Firing(event=event, firing=firing, pulse=pulse, sample0=sample0, tc=tc)

    def frames_needed(self):
        ev = self.event
        return ev.dec * (ev.first_sample + ev.depth_count)

    def last_frame(self):
        return self.sample0 + self.frames_needed() - 1

    def drained_cycle(self):
        """Core cycle (from c0) at which the firing has drained."""
        entry = CYCLES_PER_FRAME * self.last_frame() + 2
        return entry + SLOT_LAUNCH_OFFSET + COMPOUND_OUT_OFFSET


@dataclass
class Record:
    event: Event
    firing: int
    line: int
    exact: np.ndarray
    quantized: np.ndarray
    newest_gap: np.ndarray
    geo: Geometry = None
    tolerance: np.ndarray = None    # bound on |out - quantized|, I and Q, from either-way taps
    either_taps: np.ndarray = None  # marked taps per depth, over the group's events
    event_line: int = None          # line within the event where line is the image line
    header_flags: int = None        # flags where they are not the event's own

    @property
    def flags(self):
        return self.event.flags if self.header_flags is None else self.header_flags

    @property
    def source_line(self):
        return self.line if self.event_line is None else self.event_line

    @property
    def count(self):
        return self.event.depth_count

    @property
    def length(self):
        return 1 + (self.count + 7) // 8


def run(cfg, firings, frames, exact_only=False, keep_partial=False, tables=(), window=None,
        saturated=None, clip=False, aborted=(), outcome=None):
    """Beamform every firing from raw frames (frames, channels), compound and make records.

    With keep_partial the partial sums of first and accumulate events are returned as well.
    A list given as window receives the window_counts of every firing, and a list given as
    saturated the number of output samples j of every firing in which the line sum or the
    accumulator saturates on any line. With clip the float64 samples are clamped to the
    24-bit range where the bit-exact path saturates.
    aborted holds the positions in firings of the firings aborted after their first slot. A
    list given as outcome receives OUTCOME_WRITTEN, OUTCOME_ABORTED or OUTCOME_GROUP_INVALID
    for every firing, by the group-valid rule of Compounding.
    tables names the float stages that depart from the reference alone, to measure each error
    source: "mixer" and "rotation" take their own integer trig table in place of exact
    trigonometry, and "delay" interpolates and rotates at 64 tau instead of the rounded D.
    """
    if any(fire.event.rtb for fire in firings):
        return run_slots(cfg, firings, frames, exact_only, keep_partial, tables, window, saturated,
                         clip, aborted, outcome)
    records = []
    accumulator = None
    group_valid = False
    for position, fire in enumerate(firings):
        ev = fire.event
        geo = geometry(cfg, ev, fire.tc)

        # any abort clears the group-valid flag, a first event that drains sets it. An
        # aborted firing counts the taps of its slots up to the abort, which the model does
        # not place, so it must have no live tap outside the window.
        if position in aborted:
            if window_counts(geo) != (0, 0):
                raise ValueError("aborted firing %d has live taps outside the window" % position)
            group_valid = False
            if ev.compound == COMPOUND_LAST:
                accumulator = None
            if outcome is not None:
                outcome.append(OUTCOME_ABORTED)
            continue
        if window is not None:
            window.append(window_counts(geo))
        if ev.compound == COMPOUND_FIRST:
            group_valid = True
        if ev.compound == COMPOUND_LAST and not group_valid:
            accumulator = None
            if outcome is not None:
                outcome.append(OUTCOME_GROUP_INVALID)
            continue
        if outcome is not None:
            outcome.append(OUTCOME_WRITTEN)

        samples = ev.first_sample + ev.depth_count
        raw = frames[fire.sample0:fire.sample0 + ev.dec * samples].T
        iq = demodulate(cfg, ingress(cfg, raw, True), ev.dec, samples, True, "mixer" in tables)
        exact = beamform(geo, ev.shift, iq, True, tables)
        shape = (ev.lines, ev.depth_count)
        tolerance = np.zeros(shape + (2,), dtype=np.int64)
        either = np.zeros(shape, dtype=np.int64)
        if exact_only:
            quantized = np.zeros(exact.shape + (2,), dtype=np.int64)
        else:
            iq = demodulate(cfg, ingress(cfg, raw, False), ev.dec, samples, False)
            quantized = beamform(geo, ev.shift, iq, False)
            for l in range(ev.lines):
                spread, either[l] = delay_spread(geo, l, iq)
                tolerance[l] = output_tolerance(spread, geo.gain[l], ev.shift)

        # a 24-bit sum at its limit is taken as saturated
        limit = 1 << 23
        hit = np.zeros(ev.depth_count, dtype=bool)
        if not exact_only:
            hit |= ((quantized == limit - 1) | (quantized == -limit)).any(axis=(0, 2))
        if clip:
            exact = clip_24(exact)

        # saturation of the accumulator only narrows a difference, so the bounds add
        if ev.compound in (COMPOUND_ACCUMULATE, COMPOUND_LAST):
            if accumulator is None:
                raise ValueError("compounding group without a first event")
            exact = accumulator[0] + exact
            if clip:
                exact = clip_24(exact)
            raw = accumulator[1] + quantized
            hit |= ((raw >= limit) | (raw < -limit)).any(axis=(0, 2))
            quantized = sat(raw, 24)
            tolerance = accumulator[2] + tolerance
            either = accumulator[3] + either
        if saturated is not None:
            saturated.append(int(np.count_nonzero(hit)))
        if ev.compound in (COMPOUND_FIRST, COMPOUND_ACCUMULATE):
            accumulator = (exact, quantized, tolerance, either)
            if not keep_partial:
                continue
        elif ev.compound == COMPOUND_LAST:
            accumulator = None

        # a tap outside the window is zeroed, so it is not one the sample depends on
        live = geo.weight != 0
        newest = np.where(live, geo.base + 3, np.iinfo(np.int64).min).max(axis=2)
        depth = ev.first_sample + np.arange(ev.depth_count)
        for l in range(ev.lines):
            gap = np.where(live[l].any(axis=1), depth - newest[l], -1)
            records.append(Record(event=ev, firing=fire.firing, line=l, exact=exact[l],
                                  quantized=quantized[l], newest_gap=gap, geo=geo,
                                  tolerance=tolerance[l], either_taps=either[l]))
    return records


@dataclass
class LinePlan:
    """Roles, slots, image lines and record lines of one event, by Compounding and
    Retrospective transmit beamforming."""
    roles: list             # role of each line of the event
    slots: list             # slot of each line
    image_lines: list       # header line of each line
    records: int            # record lines, lines 0 to records - 1
    slot_roles: dict        # role of every slot that the event uses
    earlier: bool           # the group has earlier events, so the word is read
    later: bool             # the group has later events, so the word is written back
    compounded: list        # header compounded flag of each line


def line_plan(ev):
    earlier = ev.compound in (COMPOUND_ACCUMULATE, COMPOUND_LAST)
    later = ev.compound in (COMPOUND_FIRST, COMPOUND_ACCUMULATE)
    lines = ev.lines
    if not ev.rtb:
        roles = [ev.compound] * lines
        records = lines if not later else 0
        return LinePlan(roles=roles, slots=list(range(lines)), image_lines=list(range(lines)),
                        records=records, slot_roles={slot: ev.compound for slot in range(SLOTS)},
                        earlier=earlier, later=later,
                        compounded=[ev.compound == COMPOUND_LAST] * lines)
    step = ev.line_step
    roles = []
    compounded = []
    for l in range(lines):
        before = earlier and l + step <= lines - 1
        after = later and l >= step
        roles.append(ROLE_ACCUMULATE if before and after else ROLE_FIRST if after else
                     ROLE_LAST if before else ROLE_NONE)
        compounded.append(before)
    slots = [(ev.line_base + l) % SLOTS for l in range(lines)]
    records = min(step, lines) if later else lines
    return LinePlan(roles=roles, slots=slots, image_lines=[(ev.line_base + l) % IMAGE_LINES for l in range(lines)],
                    records=records, slot_roles=dict(zip(slots, roles)), earlier=earlier, later=later,
                    compounded=compounded)


@dataclass
class Contribution:
    """Output samples of one line, float and bit-exact, with the bounds that travel with them."""
    exact: np.ndarray
    quantized: np.ndarray
    tolerance: np.ndarray
    either: np.ndarray

    def add(self, other, clip=False):
        exact = self.exact + other.exact
        if clip:
            exact = clip_24(exact)
        return Contribution(exact, sat(self.quantized + other.quantized, 24),
                            self.tolerance + other.tolerance, self.either + other.either)

    @staticmethod
    def zero(count):
        return Contribution(np.zeros(count, dtype=np.complex128), np.zeros((count, 2), dtype=np.int64),
                            np.zeros((count, 2), dtype=np.int64), np.zeros(count, dtype=np.int64))


@dataclass
class SlotFiring:
    """What one firing did to the buffer and the ring."""
    outcome: int = OUTCOME_WRITTEN
    records: list = None            # (line, sample values) of every record written
    dropped_invalid: int = 0        # record lines of role last dropped for a clear slot bit
    dropped_abort: int = 0          # record lines rolled back by an abort
    group_invalid: bool = False
    saturated: np.ndarray = None    # output samples in which an accumulator saturates


class SlotBuffer:
    """The 16 slots of the compounding buffer and their valid bits.

    A slot value of None stands for data that the model does not predict, a partial write
    of an aborted firing or a line above the line count of an event with CTRL.rtb clear.
    Such a slot is never read with its bit set in a valid sequence, which fire checks.
    """

    def __init__(self):
        self.value = [None] * SLOTS
        self.valid = np.zeros(SLOTS, dtype=bool)

    def invalidate(self):
        """Abort of any firing, or a start refused by a secondary."""
        self.valid[:] = False

    def fire(self, ev, lines, aborted=False, clip=False):
        """One firing of ev with the contributions of its lines (None where aborted)."""
        plan = line_plan(ev)
        result = SlotFiring(records=[])

        # first slot: group start, record lines of role last against their bits, then the
        # bits of every slot used with role last
        if ev.compound == COMPOUND_FIRST:
            self.valid[:] = False
        dropped = set()
        for l in range(plan.records):
            if plan.roles[l] == ROLE_LAST and not self.valid[plan.slots[l]]:
                dropped.add(l)
        for slot, role in plan.slot_roles.items():
            if role == ROLE_LAST:
                self.valid[slot] = False
        result.dropped_invalid = len(dropped)
        result.group_invalid = bool(dropped)

        if aborted:
            self.valid[:] = False
            result.outcome = OUTCOME_ABORTED
            result.dropped_abort = plan.records - len(dropped)
            if any(plan.roles[l] == ROLE_LAST and l not in dropped for l in range(plan.records)):
                result.group_invalid = True
            if plan.later:
                for slot in range(SLOTS):
                    if slot in plan.slot_roles or ev.compound == COMPOUND_FIRST:
                        self.value[slot] = None
            return result

        count = ev.depth_count
        saturated = np.zeros(count, dtype=bool)
        outputs = []
        for l in range(ev.lines):
            role = plan.roles[l]
            slot = plan.slots[l]
            out = lines[l]
            if role in (ROLE_ACCUMULATE, ROLE_LAST):
                acc = self.value[slot]
                if acc is None or len(acc.exact) != count:
                    if self.valid[slot] or (role == ROLE_LAST and l < plan.records and l not in dropped):
                        raise ValueError("event %d line %d reads slot %d, which holds no predicted value"
                                         % (ev.index, l, slot))
                    out = None
                else:
                    raw = acc.quantized + out.quantized
                    saturated |= ((raw >= 1 << 23) | (raw < -(1 << 23))).any(axis=1)
                    out = acc.add(out, clip)
            outputs.append(out)

        # write-back in slot order
        if plan.later:
            written = [None] * SLOTS if not ev.rtb else list(self.value)
            if ev.compound == COMPOUND_FIRST and ev.rtb:
                written = [Contribution.zero(count) for _ in range(SLOTS)]
            for l in range(ev.lines):
                written[plan.slots[l]] = outputs[l]
            self.value = written

        for l in range(plan.records):
            if l not in dropped:
                result.records.append((l, outputs[l]))
        if result.group_invalid:
            result.outcome = OUTCOME_GROUP_INVALID
        result.saturated = saturated

        # drain
        for slot, role in plan.slot_roles.items():
            if role == ROLE_FIRST:
                self.valid[slot] = True
        return result


def firing_contributions(cfg, fire, frames, exact_only=False, tables=(), clip=False, index_either=True):
    """Geometry, contribution of every line and line-sum saturation per depth of one firing.
    With index_either the tolerance also covers window indices that may take their neighbour."""
    ev = fire.event
    geo = geometry(cfg, ev, fire.tc)
    samples = ev.first_sample + ev.depth_count
    raw = frames[fire.sample0:fire.sample0 + ev.dec * samples].T
    iq = demodulate(cfg, ingress(cfg, raw, True), ev.dec, samples, True, "mixer" in tables)
    exact = beamform(geo, ev.shift, iq, True, tables)
    shape = (ev.lines, ev.depth_count)
    tolerance = np.zeros(shape + (2,), dtype=np.int64)
    either = np.zeros(shape, dtype=np.int64)
    if exact_only:
        quantized = np.zeros(exact.shape + (2,), dtype=np.int64)
    else:
        iq = demodulate(cfg, ingress(cfg, raw, False), ev.dec, samples, False)
        quantized = beamform(geo, ev.shift, iq, False)
        for l in range(ev.lines):
            spread, either[l] = delay_spread(geo, l, iq)
            if index_either:
                extra, marked = index_spread(geo, l, iq)
                spread = spread + extra
                either[l] += marked
            tolerance[l] = output_tolerance(spread, geo.gain[l], ev.shift)
    limit = 1 << 23
    hit = np.zeros(ev.depth_count, dtype=bool)
    if not exact_only:
        hit |= ((quantized == limit - 1) | (quantized == -limit)).any(axis=(0, 2))
    if clip:
        exact = clip_24(exact)
    lines = [Contribution(exact[l], quantized[l], tolerance[l], either[l]) for l in range(ev.lines)]
    return geo, lines, hit


def run_slots(cfg, firings, frames, exact_only=False, keep_partial=False, tables=(), window=None,
              saturated=None, clip=False, aborted=(), outcome=None, summary=None, buffer=None,
              index_either=True):
    """run by the slot rules of Compounding and Retrospective transmit beamforming, for any
    mix of events with CTRL.rtb set and clear.

    A list given as summary receives the SlotFiring of every firing. With keep_partial every
    line of every firing gives a record of the value it leaves in its slot, for the shift.
    With index_either the tolerance also covers the window indices that the specification
    lets differ by one, which run leaves out so that the released cases keep their files.
    """
    records = []
    buffer = SlotBuffer() if buffer is None else buffer
    for position, fire in enumerate(firings):
        ev = fire.event
        plan = line_plan(ev)
        if position in aborted:
            geo = geometry(cfg, ev, fire.tc)
            if window_counts(geo) != (0, 0):
                raise ValueError("aborted firing %d has live taps outside the window" % position)
            result = buffer.fire(ev, None, aborted=True)
        else:
            geo, lines, hit = firing_contributions(cfg, fire, frames, exact_only, tables, clip, index_either)
            if window is not None:
                window.append(window_counts(geo))
            result = buffer.fire(ev, lines, clip=clip)
            if saturated is not None:
                saturated.append(int(np.count_nonzero(hit | result.saturated)))
        if outcome is not None:
            outcome.append(result.outcome)
        if summary is not None:
            summary.append(result)
        if result.outcome == OUTCOME_ABORTED:
            continue

        live = geo.weight != 0
        newest = np.where(live, geo.base + 3, np.iinfo(np.int64).min).max(axis=2)
        depth = ev.first_sample + np.arange(ev.depth_count)
        written = result.records
        if keep_partial and plan.later:
            written = [(l, buffer.value[plan.slots[l]]) for l in range(ev.lines)]
        for l, value in written:
            if value is None:
                continue
            gap = np.where(live[l].any(axis=1), depth - newest[l], -1)
            flags = ev.flags
            if ev.rtb:
                flags = (flags & ~FLAG_COMPOUNDED) | (FLAG_COMPOUNDED if plan.compounded[l] else 0)
            records.append(Record(event=ev, firing=fire.firing, line=plan.image_lines[l], exact=value.exact,
                                  quantized=value.quantized, newest_gap=gap, geo=geo,
                                  tolerance=value.tolerance, either_taps=value.either, event_line=l,
                                  header_flags=flags if ev.rtb else None))
    return records


def slot_drops(summary):
    """DROP_COUNT and the firings that set GROUP_INVALID, from the summary of run_slots."""
    return (sum(s.dropped_invalid + s.dropped_abort for s in summary),
            sum(1 for s in summary if s.group_invalid))


def dropped_lines(firings, outcome):
    """DROP_COUNT of the firings' outcomes from run: the lines of every record-writing
    firing that was aborted or found its group invalid."""
    total = 0
    for fire, result in zip(firings, outcome):
        writes = fire.event.compound in (COMPOUND_NONE, COMPOUND_LAST)
        if result != OUTCOME_WRITTEN and writes:
            total += fire.event.lines
    return total


def invalid_groups(firings, outcome):
    """Last events that set GROUP_INVALID, those that found the flag clear or were aborted."""
    return sum(1 for fire, result in zip(firings, outcome)
               if fire.event.compound == COMPOUND_LAST and result != OUTCOME_WRITTEN)


def clip_24(values):
    """I and Q of float64 samples clamped to the signed 24-bit range, as sat_24 does."""
    low, high = -float(1 << 23), float((1 << 23) - 1)
    return np.clip(values.real, low, high) + 1j * np.clip(values.imag, low, high)


def error_db(records):
    signal = sum(float(np.sum(np.abs(r.exact) ** 2)) for r in records)
    error = sum(float(np.sum(np.abs(r.quantized[:, 0] + 1j * r.quantized[:, 1] - r.exact) ** 2))
                for r in records)
    return 10 * math.log10(signal / error) if error > 0 else math.inf


def float_error_db(reference, other):
    """Error power of one float run against another of the same firings, in dB below signal."""
    signal = sum(float(np.sum(np.abs(r.exact) ** 2)) for r in reference)
    error = sum(float(np.sum(np.abs(o.exact - r.exact) ** 2)) for r, o in zip(reference, other))
    return 10 * math.log10(signal / error) if error > 0 else math.inf


BUDGET_RUNS = (("mixer",), ("rotation",), ("delay",), ("mixer", "rotation"))


def error_budget(records, runs):
    """Each error source alone and the total, in dB below signal, from the float runs named
    by BUDGET_RUNS. The datapath rounding is the bit-exact prediction against the float path
    with both trig tables."""
    both = runs[("mixer", "rotation")]
    rounding = error_db([Record(event=r.event, firing=r.firing, line=r.line, exact=t.exact,
                                quantized=r.quantized, newest_gap=r.newest_gap)
                         for r, t in zip(records, both)])
    return dict(rounding=rounding, mixer=float_error_db(records, runs[("mixer",)]),
                rotation=float_error_db(records, runs[("rotation",)]),
                delay=float_error_db(records, runs[("delay",)]),
                tables=float_error_db(records, both), total=error_db(records))


def table_error_db(cfg, firings, frames, records, clip=False, aborted=()):
    runs = {tables: run(cfg, firings, frames, exact_only=True, tables=tables, clip=clip, aborted=aborted)
            for tables in BUDGET_RUNS}
    return error_budget(records, runs)


def tolerance_summary(records):
    """Marked taps, samples with a tolerance and the largest tolerance of a list of records."""
    return dict(taps=int(sum(r.either_taps.sum() for r in records)),
                samples=int(sum(np.count_nonzero(r.tolerance.max(axis=1)) for r in records)),
                total=int(sum(len(r.tolerance) for r in records)),
                largest=int(max(r.tolerance.max() for r in records)))


# cascade of two chips, each with its own 128 channels
ROLE_SINGLE = 0
ROLE_PRIMARY = 1
ROLE_SECONDARY = 2
TRIG_NONE = 3
FLAG_CASCADE_SUM = 1 << 2
CASCADE_CHIPS = 2
CASCADE_ELEMENTS = CASCADE_CHIPS * NUM_CHANNELS


def chip_probe(probe, chip):
    """Elements 128 chip to 128 chip + 127 of a 256-element probe, in the chip's own table."""
    part = slice(NUM_CHANNELS * chip, NUM_CHANNELS * (chip + 1))
    return Probe(x_mm=probe.x_mm[part], z_mm=probe.z_mm[part], normal_x=probe.normal_x[part],
                 normal_z=probe.normal_z[part], dead=probe.dead[part],
                 channel_map=np.arange(NUM_CHANNELS), lens_delay=probe.lens_delay)


def cascade_reference_mm(probe, spec):
    """TX_REF of a cascaded event: the firing reference over both chips' firing elements."""
    first, last = spec.aperture
    fires = np.zeros(len(probe.x_mm), dtype=bool)
    for chip in range(len(probe.x_mm) // NUM_CHANNELS):
        fires[NUM_CHANNELS * chip + first:NUM_CHANNELS * chip + last + 1] = True
    fires &= ~probe.dead
    x = np.array([signed(mm_word(v), 32) for v in probe.x_mm]) / 1024.0
    z = np.array([signed(mm_word(v), 32) for v in probe.z_mm]) / 1024.0
    if spec.mode == MODE_PLANE:
        steer = math.radians(spec.steer_deg)
        n = np.array([q15(math.sin(steer)), q15(math.cos(steer))]) / 32768.0
        return float((x * n[0] + z * n[1])[fires].min())
    distance = np.hypot(x - spec.tx_mm[0], z - spec.tx_mm[1])
    if spec.mode == MODE_FOCUSED:
        return float(distance[fires].max())
    return float(distance[fires].min())


def raw_line_sum(geo, line, iq, exact, tables=()):
    """Raw sum S of one line over the chip's channels: complex, or integer I and Q."""
    if exact:
        return exact_lanes(geo, line, iq, tables).sum(-1)
    v_i, v_q = lane_outputs(iq, geo.base[line], geo.frac[line], geo.phase[line], geo.weight[line])
    return np.stack([v_i.sum(-1), v_q.sum(-1)], axis=1)


def scale_sum(total, gain, shift, exact):
    if exact:
        return total * gain / 2.0 ** (14 + shift)
    return sat(rnd(total * gain[:, None], 14 + shift), 24)


def chip_sums(cfg, fire, frames, exact_only, tables=(), index_either=False):
    """Geometry, raw line sums and their either-way spread of one chip's firing."""
    ev = fire.event
    geo = geometry(cfg, ev, fire.tc)
    samples = ev.first_sample + ev.depth_count
    raw = frames[fire.sample0:fire.sample0 + ev.dec * samples].T
    iq = demodulate(cfg, ingress(cfg, raw, True), ev.dec, samples, True, "mixer" in tables)
    exact = np.stack([raw_line_sum(geo, l, iq, True, tables) for l in range(ev.lines)])
    spread = np.zeros(exact.shape + (2,), dtype=np.int64)
    either = np.zeros(exact.shape, dtype=np.int64)
    if exact_only:
        quantized = np.zeros(exact.shape + (2,), dtype=np.int64)
    else:
        iq = demodulate(cfg, ingress(cfg, raw, False), ev.dec, samples, False)
        quantized = np.stack([raw_line_sum(geo, l, iq, False) for l in range(ev.lines)])
        for l in range(ev.lines):
            spread[l], either[l] = delay_spread(geo, l, iq)
            if index_either:
                extra, marked = index_spread(geo, l, iq)
                spread[l] += extra
                either[l] += marked
    return geo, exact, quantized, spread, either


def newest_gaps(geos, ev):
    """d_j minus the newest live tap over the given chips' channels, -1 without a live tap."""
    live = np.concatenate([g.weight_raw != 0 for g in geos], axis=2)
    base = np.concatenate([g.base for g in geos], axis=2)
    newest = np.where(live, base + 3, np.iinfo(np.int64).min).max(axis=2)
    depth = ev.first_sample + np.arange(ev.depth_count)
    return np.where(live.any(axis=2), depth[None, :] - newest, -1)


def run_cascade(cfgs, firings, frames, exact_only=False, keep_partial=False, tables=(), aborted=(),
                summary=None, buffers=None, index_either=False):
    """Records of the primary (chip 0, cascade sum) and of the secondary (chip 1, own sum).

    cfgs, firings and frames are per chip. Both chips hold the same event table and run
    the same firings, each with its own tc. tables is as in run.
    A list with an RTB event is run through one SlotBuffer per chip (buffers, or two new
    ones). aborted then names the positions of firings aborted on both chips after their
    first slot, and summary, a pair of lists, receives each chip's SlotFiring per firing.
    index_either adds the window indices that may differ by one to the tolerance, as in
    run_slots.
    """
    if buffers is None and any(fire.event.rtb for fire in firings[0]):
        buffers = (SlotBuffer(), SlotBuffer())
    records = ([], [])
    accumulator = [None, None]
    for position, (primary, secondary) in enumerate(zip(*firings)):
        ev = primary.event
        if buffers is not None and position in aborted:
            for chip in range(CASCADE_CHIPS):
                result = buffers[chip].fire(ev, None, aborted=True)
                if summary is not None:
                    summary[chip].append(result)
            continue
        geo_p, exact_p, quant_p, spread_p, either_p = chip_sums(cfgs[0], primary, frames[0],
                                                                exact_only, tables, index_either)
        geo_s, exact_s, quant_s, spread_s, either_s = chip_sums(cfgs[1], secondary, frames[1],
                                                                exact_only, tables, index_either)
        sums = ((exact_p + exact_s, quant_p + quant_s, spread_p + spread_s, either_p + either_s,
                 geo_p, (geo_p, geo_s)),
                (exact_s, quant_s, spread_s, either_s, geo_s, (geo_s,)))
        for chip, (exact_sum, quant_sum, spread, either, geo, live_geos) in enumerate(sums):
            exact = np.stack([scale_sum(exact_sum[l], line_gain(geo, l, True), ev.shift, True)
                              for l in range(ev.lines)])
            quantized = np.stack([scale_sum(quant_sum[l], geo.gain[l], ev.shift, False)
                                  for l in range(ev.lines)])
            tolerance = np.stack([output_tolerance(spread[l], geo.gain[l], ev.shift)
                                  for l in range(ev.lines)])
            if buffers is not None:
                plan = line_plan(ev)
                result = buffers[chip].fire(ev, [Contribution(exact[l], quantized[l], tolerance[l], either[l])
                                                 for l in range(ev.lines)])
                if summary is not None:
                    summary[chip].append(result)
                written = result.records
                if keep_partial and plan.later:
                    written = [(l, buffers[chip].value[plan.slots[l]]) for l in range(ev.lines)]
                gaps = newest_gaps(live_geos, ev)
                for l, value in written:
                    if value is None:
                        continue
                    flags = None
                    if ev.rtb:
                        flags = (ev.flags & ~FLAG_COMPOUNDED) | (FLAG_COMPOUNDED if plan.compounded[l] else 0)
                    records[chip].append(Record(event=ev, firing=primary.firing, line=plan.image_lines[l],
                                                exact=value.exact, quantized=value.quantized,
                                                newest_gap=gaps[l], geo=geo, tolerance=value.tolerance,
                                                either_taps=value.either, event_line=l, header_flags=flags))
                continue
            if ev.compound in (COMPOUND_ACCUMULATE, COMPOUND_LAST):
                if accumulator[chip] is None:
                    raise ValueError("compounding group without a first event")
                exact = accumulator[chip][0] + exact
                quantized = sat(accumulator[chip][1] + quantized, 24)
                tolerance = accumulator[chip][2] + tolerance
                either = accumulator[chip][3] + either
            if ev.compound in (COMPOUND_FIRST, COMPOUND_ACCUMULATE):
                accumulator[chip] = (exact, quantized, tolerance, either)
                if not keep_partial:
                    continue
            else:
                accumulator[chip] = None
            gaps = newest_gaps(live_geos, ev)
            for l in range(ev.lines):
                records[chip].append(Record(event=ev, firing=primary.firing, line=l, exact=exact[l],
                                            quantized=quantized[l], newest_gap=gaps[l], geo=geo,
                                            tolerance=tolerance[l], either_taps=either[l]))
    return records
