"""Transaction-level reference model of the Hoverfly-BSI block.

The model follows the interface specification. It is driven in script
order by hvf_session, which also tracks what the testbench cannot time
exactly and turns it into sets of allowed outcomes.
"""

import copy
import math

import numpy as np

SEQ_BITS = 32
SEQ_MASK = (1 << SEQ_BITS) - 1

BEAMS = 32
QUEUE_ENTRIES = 64
WINDOW_CODES = 16
INVALID_RANGES = 32
GAIN_GROUP = 64
HIST_BINS = 64
HIST_OFFSET = 12
COUNTERS = 31

# record types
REC_RESULT = 1
REC_DROP = 2
REC_VECTOR = 3

# drop reasons
DROP_NONE = 0
DROP_DISABLED = 1
DROP_BAD_PARAM = 2
DROP_BAD_DM = 3
DROP_TOO_LONG = 4
DROP_EXPIRED = 5
DROP_FUTURE = 6
DROP_GENERATION = 7
DROP_QUEUE_FULL = 8
DROP_EVICTED = 9
DROP_TIMEOUT = 10

REASON_NAMES = {
    DROP_DISABLED: "DISABLED",
    DROP_BAD_PARAM: "BAD_PARAM",
    DROP_BAD_DM: "BAD_DM",
    DROP_TOO_LONG: "TOO_LONG",
    DROP_EXPIRED: "EXPIRED",
    DROP_FUTURE: "FUTURE",
    DROP_GENERATION: "GENERATION",
    DROP_QUEUE_FULL: "QUEUE_FULL",
    DROP_EVICTED: "EVICTED",
    DROP_TIMEOUT: "TIMEOUT",
}

# flags
FLAG_GAP = 1 << 0
FLAG_RACE = 1 << 1
FLAG_RDERR = 1 << 2
FLAG_MASKED = 1 << 3
FLAG_NEG = 1 << 4
FLAG_TABLE = 1 << 5
FLAG_SINGULAR = 1 << 6
FLAG_ARRIVAL = 1 << 7
# any of these leaves a subband unmeasured
FLAGS_UNMEASURED = FLAG_GAP | FLAG_RACE | FLAG_RDERR | FLAG_MASKED | FLAG_TABLE

# counters
CNT_ROW_OK = 0
CNT_INVALID_RANGE = 1
CNT_SHORT = 2
CNT_LONG = 3
CNT_NOBUF = 4
CNT_PKT_SEQ = 5
CNT_RESTART = 6
CNT_WR_ERROR = 7
CNT_DISCARD = 8
CNT_CAND_IN = 9
CNT_ADMIT = 10
CNT_DISPATCH = 11
CNT_RESULT = 12
CNT_DROP = 13
CNT_RD_ERROR = 14
CNT_APB_REFUSED = 15
CNT_SWITCH_REFUSED = 16
CNT_SWITCH_DONE = 17
CNT_RACE = 18
CNT_GAP = 19
CNT_GEN_BUMP = 20
CNT_DROP_REASON0 = 20

# registers
REG_ID = 0x000
REG_BUILD = 0x004
REG_BUILD2 = 0x008
REG_CTRL = 0x010
REG_STATUS = 0x014
REG_SWITCH = 0x018
REG_BANK_REFS = 0x01C
REG_RING_BASE_LO = 0x020
REG_RING_BASE_HI = 0x024
REG_BEAM_STRIDE_LO = 0x028
REG_BEAM_STRIDE_HI = 0x02C
REG_RING_DEPTH = 0x030
REG_MARGIN = 0x034
REG_AGE_TICK = 0x038
REG_TIMEOUT = 0x03C
REG_IRQ_STATUS = 0x040
REG_IRQ_ENABLE = 0x044
REG_IRQ_COUNT = 0x048
REG_IRQ_TIME = 0x04C
REG_COUNTER_CLEAR = 0x080
REG_COUNTER0 = 0x100

ID_VALUE = 0x48564601

CTRL_ENABLE = 1 << 0
CTRL_INGEST_EN = 1 << 1
CTRL_VECTOR_EN = 1 << 2

IRQ_RECORDS = 1 << 0
IRQ_ERROR = 1 << 1
IRQ_SWITCH_DONE = 1 << 2

BANK_BASE = (0x20000, 0x30000)
TBL_DELAY = 0x0000
TBL_LOGFREQ = 0x8000
TBL_GAIN = 0xC000
TBL_MASK = 0xE000
TBL_CHANNELS = 0xF000
TBL_SUBBANDS = 0xF004
TBL_SB_CHANNELS = 0xF008
TBL_C_MAX = 0xF00C
TBL_FIT_MODE = 0xF010
TBL_MASK_MULT = 0xF014
TBL_DET_THRESH = 0xF018
TBL_DELAY_MODE = 0xF01C
TBL_WINDOW = 0xF080
TBL_EDGE = 0xF100
TBL_TAIL = 0xF180
TBL_REF_DELAY = 0xF200
TBL_SCALE = 0xF300

CONST_FRAC = 20
DFRAC = 8
DELAY_NEAREST = 0
DELAY_LINEAR = 1
VEC_SB_WORDS = 7
RESULT_WORDS = 7
EDGE_FRAC = 8
TAU_FRAC = 16
DMCHI_BITS = 24
LOGFREQ_FRAC = 14
RES_FRAC = 16
CHI_FRAC = 8
BEAT_BYTES = 32
BURST_BYTES = 256
SCALE_BITS = 17
SCALE_FRAC = 16
SCALE_ONE = 1 << SCALE_FRAC


def seq_diff(a, b):
    """a - b modulo 2^32 read as a signed number."""
    d = (a - b) & SEQ_MASK
    return d - (1 << SEQ_BITS) if d >> (SEQ_BITS - 1) else d


def older(a, b):
    return seq_diff(a, b) < 0


def seq_add(a, n):
    return (a + n) & SEQ_MASK


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Build:
    """Build maximums of one shipped build."""

    SHIPPED = {
        "hvf": (4096, 16, 1024),
        "hvf_narrow": (1024, 32, 32),
        "hvf_wide": (8192, 8, 1024),
    }

    def __init__(self, name="hvf", addr_width=40):
        self.name = name
        self.channels, self.subbands, self.max_window = self.SHIPPED[name]
        self.addr_width = addr_width
        self.gain_groups = self.channels // GAIN_GROUP


class Window:
    def __init__(self, on=0, pre=0, post=0, guard=0, tail=0):
        self.on = on
        self.pre = pre
        self.post = post
        self.guard = guard
        self.tail = tail

    def valid(self, build):
        return (1 <= self.on <= build.max_window and self.on + self.tail <= build.max_window
                and self.pre <= build.max_window
                and self.post <= build.max_window and self.pre + self.post >= 2
                and self.guard <= 1023)

    @property
    def n_off(self):
        return self.pre + self.post


class Bank:
    """Tables and parameters of one bank."""

    def __init__(self, build):
        self.build = build
        channels = build.channels
        self.delay = np.zeros(channels, dtype=np.int64)
        self.logfreq = np.zeros(channels, dtype=np.int64)
        self.gain = np.zeros(BEAMS * build.gain_groups, dtype=np.int64)
        self.mask = np.zeros(channels, dtype=bool)
        self.channels = 0
        self.subbands = 0
        self.sb_channels = 0
        self.c_max = 0
        self.fit_mode = 0
        self.mask_mult = 0
        self.det_thresh = 0
        self.delay_mode = DELAY_NEAREST
        self.window = [Window() for _ in range(WINDOW_CODES)]
        self.edge = np.zeros(WINDOW_CODES, dtype=np.int64)
        self.ref_delay = np.zeros(build.subbands, dtype=np.int64)
        self.scale = np.zeros(build.subbands, dtype=np.int64)
        self.written = False
        self.epoch = 0
        self.refs = 0

    def clear_parameters(self):
        """Reset clears the parameters, window entries with their tails, EDGE,
        REF_DELAY and SCALE; the channel tables keep their contents."""
        for name in self.PARAM_BITS:
            setattr(self, name, 0)
        self.window = [Window() for _ in range(WINDOW_CODES)]
        self.edge[:] = 0
        self.ref_delay[:] = 0
        self.scale[:] = 0

    def consistent(self):
        b = self.build
        return (self.subbands * self.sb_channels == self.channels
                and self.channels <= b.channels
                and 4 <= self.subbands <= b.subbands
                and self.sb_channels % 32 == 0
                and 32 <= self.sb_channels <= 1024)

    def layout(self):
        return (self.channels, self.subbands, self.sb_channels)

    def scale_max(self):
        """SCALE_max over subbands 0 to SUBBANDS - 1."""
        used = min(int(self.subbands), len(self.scale))
        return int(self.scale[:used].max()) if used else 0

    def tails(self, window):
        """X_j of every subband for a window entry."""
        return [subband_tail(window.tail, int(s)) for s in self.scale[:self.subbands]]

    def tables(self):
        """A frozen copy for the jobs that reference this bank."""
        snap = copy.copy(self)
        snap.delay = self.delay.copy()
        snap.logfreq = self.logfreq.copy()
        snap.gain = self.gain.copy()
        snap.mask = self.mask.copy()
        snap.edge = self.edge.copy()
        snap.ref_delay = self.ref_delay.copy()
        snap.scale = self.scale.copy()
        snap.window = [copy.copy(w) for w in self.window]
        return snap

    # table window, offsets within the bank
    def decode(self, offset):
        """Return (kind, index) of a bank offset, or None if undefined."""
        if offset & 3:
            return None
        b = self.build
        if TBL_DELAY <= offset < TBL_DELAY + 4 * b.channels:
            return ("delay", (offset - TBL_DELAY) >> 2)
        if TBL_LOGFREQ <= offset < TBL_LOGFREQ + 2 * b.channels:
            return ("logfreq", (offset - TBL_LOGFREQ) >> 2)
        if TBL_GAIN <= offset < TBL_GAIN + 2 * BEAMS * b.gain_groups:
            return ("gain", (offset - TBL_GAIN) >> 2)
        if TBL_MASK <= offset < TBL_MASK + b.channels // 8:
            return ("mask", (offset - TBL_MASK) >> 2)
        params = {
            TBL_CHANNELS: "channels",
            TBL_SUBBANDS: "subbands",
            TBL_SB_CHANNELS: "sb_channels",
            TBL_C_MAX: "c_max",
            TBL_FIT_MODE: "fit_mode",
            TBL_MASK_MULT: "mask_mult",
            TBL_DET_THRESH: "det_thresh",
            TBL_DELAY_MODE: "delay_mode",
        }
        if offset in params:
            return ("param", params[offset])
        if TBL_WINDOW <= offset < TBL_WINDOW + 8 * WINDOW_CODES:
            return ("window", (offset - TBL_WINDOW) >> 2)
        if TBL_EDGE <= offset < TBL_EDGE + 4 * WINDOW_CODES:
            return ("edge", (offset - TBL_EDGE) >> 2)
        if TBL_TAIL <= offset < TBL_TAIL + 4 * WINDOW_CODES:
            return ("tail", (offset - TBL_TAIL) >> 2)
        if TBL_REF_DELAY <= offset < TBL_REF_DELAY + 4 * b.subbands:
            return ("ref_delay", (offset - TBL_REF_DELAY) >> 2)
        if TBL_SCALE <= offset < TBL_SCALE + 4 * b.subbands:
            return ("scale", (offset - TBL_SCALE) >> 2)
        return None

    @staticmethod
    def refuses(kind, data):
        """A write the bank refuses for its value: a SCALE above 1.0."""
        return kind == "scale" and (data & 0xFFFFFFFF) > SCALE_ONE

    PARAM_BITS = {
        "channels": 16,
        "subbands": 8,
        "sb_channels": 16,
        "c_max": 24,
        "fit_mode": 1,
        "mask_mult": 16,
        "det_thresh": 32,
        "delay_mode": 1,
    }

    def write(self, kind, index, data):
        if kind == "delay":
            self.delay[index] = data & 0xFFFFFF
        elif kind == "logfreq":
            self.logfreq[2 * index] = to_signed(data, 16)
            self.logfreq[2 * index + 1] = to_signed(data >> 16, 16)
        elif kind == "gain":
            self.gain[2 * index] = data & 0xFFFF
            self.gain[2 * index + 1] = (data >> 16) & 0xFFFF
        elif kind == "mask":
            for n in range(32):
                self.mask[32 * index + n] = bool((data >> n) & 1)
        elif kind == "param":
            setattr(self, index, data & ((1 << self.PARAM_BITS[index]) - 1))
        elif kind == "window":
            entry = self.window[index >> 1]
            if index & 1:
                entry.post = data & 0xFFFF
                entry.guard = (data >> 16) & 0xFFFF
            else:
                entry.on = data & 0xFFFF
                entry.pre = (data >> 16) & 0xFFFF
        elif kind == "edge":
            self.edge[index] = data & 0xFFFF
        elif kind == "ref_delay":
            self.ref_delay[index] = data & 0xFFFFFF
        elif kind == "tail":
            self.window[index].tail = data & 0xFFFF
        elif kind == "scale":
            self.scale[index] = data & ((1 << SCALE_BITS) - 1)

    def read(self, kind, index):
        if kind == "delay":
            return int(self.delay[index])
        if kind == "logfreq":
            return (int(self.logfreq[2 * index]) & 0xFFFF) | (
                (int(self.logfreq[2 * index + 1]) & 0xFFFF) << 16)
        if kind == "gain":
            return int(self.gain[2 * index]) | (int(self.gain[2 * index + 1]) << 16)
        if kind == "mask":
            value = 0
            for n in range(32):
                value |= int(self.mask[32 * index + n]) << n
            return value
        if kind == "param":
            return getattr(self, index)
        if kind == "window":
            entry = self.window[index >> 1]
            if index & 1:
                return entry.post | (entry.guard << 16)
            return entry.on | (entry.pre << 16)
        if kind == "edge":
            return int(self.edge[index])
        if kind == "ref_delay":
            return int(self.ref_delay[index])
        if kind == "tail":
            return self.window[index].tail
        if kind == "scale":
            return int(self.scale[index])
        raise ValueError(kind)


class Layout:
    """Ring layout latched at a generation bump."""

    def __init__(self, base, stride, depth, channels, subbands, sb_channels):
        self.base = base
        self.stride = stride
        self.depth = depth
        self.channels = channels
        self.subbands = subbands
        self.sb_channels = sb_channels

    def address(self, beam, subband, slot, offset=0):
        return (self.base + beam * self.stride + subband * self.depth * self.sb_channels
                + slot * self.sb_channels + offset)

    def key(self):
        return (self.channels, self.subbands, self.sb_channels)


class BeamRing:
    """Pointers of one beam."""

    def __init__(self):
        self.started = False
        self.expected = 0
        self.issued = 0
        self.committed = 0
        self.oldest = 0
        self.gen_start = 0
        # counted without the 8-bit wrap, so a job stays stale after 256 changes
        self.gen = 0
        self.restart_point = None

    def start(self, seq):
        self.started = True
        self.expected = seq
        self.issued = seq
        self.committed = seq
        self.oldest = seq
        self.gen_start = seq

    def raise_oldest(self, seq):
        if older(self.oldest, seq):
            self.oldest = seq


class RingState:
    """Ring pointers of all beams and the invalid-range table."""

    def __init__(self):
        self.beams = [BeamRing() for _ in range(BEAMS)]
        self.ranges = []  # (beam, first, last) in the order they were added

    def copy(self):
        snap = RingState()
        snap.beams = [copy.copy(b) for b in self.beams]
        snap.ranges = list(self.ranges)
        return snap

    def in_range(self, beam, row):
        for rb, first, last in self.ranges:
            if rb == beam and not older(row, first) and not older(last, row):
                return True
        return False

    def readable(self, beam, row):
        ring = self.beams[beam]
        return (not older(row, ring.oldest) and older(row, ring.committed)
                and not self.in_range(beam, row))

    def drop_dead_ranges(self):
        self.ranges = [(b, f, l) for (b, f, l) in self.ranges
                       if not older(l, self.beams[b].oldest)]

    def add_range(self, beam, first, last):
        self.drop_dead_ranges()
        if len(self.ranges) >= INVALID_RANGES:
            rb, _, rlast = self.ranges.pop(0)
            self.beams[rb].raise_oldest(seq_add(rlast, 1))
            self.drop_dead_ranges()
        self.ranges.append((beam, first, last))

    def retire_beam_ranges(self, beam):
        self.ranges = [r for r in self.ranges if r[0] != beam]


class Candidate:
    def __init__(self, seq, dm, wcode, beam, snr, tag):
        self.seq = seq & SEQ_MASK
        self.dm = dm & 0xFFFF
        self.wcode = wcode & 0xF
        self.beam = beam & 0x3F
        self.snr = snr & 0xFFFF
        self.tag = tag & 0xFFFF

    def tdata(self):
        return (self.seq | (self.dm << 32) | (self.wcode << 48) | (self.beam << 52)
                | (self.snr << 64) | (self.tag << 80))


def largest_delay8(dm, c_max):
    """D8, the largest delay in 1/256 row."""
    return (dm * c_max + (1 << (CONST_FRAC - DFRAC - 1))) >> (CONST_FRAC - DFRAC)


def largest_delay(dm, c_max, mode=DELAY_NEAREST):
    if mode == DELAY_LINEAR:
        return largest_delay8(dm, c_max) >> DFRAC
    return (dm * c_max + (1 << (CONST_FRAC - 1))) >> CONST_FRAC


def extra_rows(mode):
    """L, the row that linear mode adds to the window and to every span."""
    return 1 if mode == DELAY_LINEAR else 0


def subband_tail(tail, scale):
    """X_j = (tail * SCALE_j + 2^16 - 1) >> 16."""
    return (int(tail) * int(scale) + SCALE_ONE - 1) >> SCALE_FRAC


def longest_tail(bank, window):
    """X_max of a window entry in a bank, from the bank's SCALE_max."""
    if getattr(bank, "scale", None) is None:
        return 0
    return subband_tail(getattr(window, "tail", 0), bank.scale_max())


def row_range(cand, window, c_max, mode=DELAY_NEAREST, x_max=0):
    """First and last row of a candidate, and D; x_max is the job's X_max."""
    big_d = largest_delay(cand.dm, c_max, mode)
    first = seq_add(cand.seq, -(window.pre + window.guard))
    last = seq_add(cand.seq, big_d + window.on + x_max + extra_rows(mode) + window.guard
                   + window.post - 1)
    return first, last, big_d


def admission(cand, enabled, bank, build, depth, margin, ring):
    """Intake checks 1 to 7, in the order of the specification.

    Returns (reason, first, last, D); reason 0 means the candidate passes
    and only the queue check remains.
    """
    if not enabled or bank is None:
        return DROP_DISABLED, 0, 0, 0
    window = bank.window[cand.wcode]
    if cand.beam >= BEAMS or not window.valid(build):
        return DROP_BAD_PARAM, 0, 0, 0
    mode = delay_mode_of(bank)
    x_max = longest_tail(bank, window)
    first, last, big_d = row_range(cand, window, bank.c_max, mode, x_max)
    if big_d >= depth or big_d >= 65536:
        return DROP_BAD_DM, first, last, big_d
    length = (big_d + window.on + x_max + extra_rows(mode) + window.post + window.pre
              + 2 * window.guard)
    if length > depth - margin:
        return DROP_TOO_LONG, first, last, big_d
    beam = ring.beams[cand.beam]
    if not beam.started or older(first, beam.gen_start):
        return DROP_GENERATION, first, last, big_d
    if older(first, seq_add(beam.oldest, margin)):
        return DROP_EXPIRED, first, last, big_d
    if seq_diff(last, beam.committed) >= depth:
        return DROP_FUTURE, first, last, big_d
    return DROP_NONE, first, last, big_d


def dispatch_check(job, ring, margin):
    """Checks repeated in the queue and at dispatch; 0 when the job may go."""
    beam = ring.beams[job.cand.beam]
    if beam.gen != job.gen or older(job.first, beam.gen_start):
        return DROP_GENERATION
    if older(job.first, seq_add(beam.oldest, margin)):
        return DROP_EXPIRED
    return DROP_NONE


def job_ready(job, ring):
    return older(job.last, ring.beams[job.cand.beam].committed)


# job processing

def delay_mode_of(bank):
    return getattr(bank, "delay_mode", DELAY_NEAREST)


def channel_delays8(bank, dm):
    """Clipped d8 of every channel in linear mode, and the TABLE condition."""
    raw = (dm * bank.delay[:bank.channels] + (1 << (CONST_FRAC - DFRAC - 1))) >> (
        CONST_FRAC - DFRAC)
    big_d8 = largest_delay8(dm, bank.c_max)
    return np.minimum(raw, big_d8), raw > big_d8


def channel_delays(bank, dm, big_d):
    """Whole-row delays i_k and the TABLE condition, in the bank's delay mode.

    big_d is D of nearest mode. Linear mode clips d8 against the bank's D8."""
    if delay_mode_of(bank) == DELAY_LINEAR:
        d8, clipped = channel_delays8(bank, dm)
        return d8 >> DFRAC, clipped
    raw = (dm * bank.delay[:bank.channels] + (1 << (CONST_FRAC - 1))) >> CONST_FRAC
    return np.minimum(raw, big_d), raw > big_d


def channel_fractions(bank, dm):
    """f_k of every channel, 0 in nearest mode."""
    if delay_mode_of(bank) == DELAY_LINEAR:
        d8, _ = channel_delays8(bank, dm)
        return d8 & ((1 << DFRAC) - 1)
    return np.zeros(bank.channels, dtype=np.int64)


def bank_tail(bank, window, subband):
    """X_j of one subband; a bank without a SCALE table has no tails."""
    scale = getattr(bank, "scale", None)
    if scale is None:
        return 0
    return subband_tail(getattr(window, "tail", 0), int(scale[subband]))


def subband_spans(bank, cand, window, delays):
    """Per subband: (first row, last row) as signed offsets from the sequence."""
    spans = []
    width = bank.sb_channels
    extra = extra_rows(delay_mode_of(bank))
    for j in range(bank.subbands):
        d = delays[j * width:(j + 1) * width]
        dmin = int(d.min())
        dmax = int(d.max())
        w_on = window.on + bank_tail(bank, window, j)
        spans.append((dmin - window.pre - window.guard,
                      dmax + w_on + extra + window.guard + window.post - 1))
    return spans


def on_weights(mode, on, fractions):
    """a_k(p) for p = 0 to on + L - 1, one row per lag, one column per channel."""
    fractions = np.asarray(fractions, dtype=np.int64)
    full = 1 << DFRAC
    if mode != DELAY_LINEAR:
        return np.full((on, len(fractions)), full, dtype=np.int64)
    weights = np.full((on + 1, len(fractions)), full, dtype=np.int64)
    weights[0] = full - fractions
    weights[on] = fractions
    return weights


def moment_weights(mode, on, fractions):
    """t_k(p) = a_k(p) (2p - on + 1) - 2 f_k [p >= 1], laid out as on_weights."""
    fractions = np.asarray(fractions, dtype=np.int64)
    weights = on_weights(mode, on, fractions)
    lags = np.arange(weights.shape[0], dtype=np.int64)[:, None]
    moments = weights * (2 * lags - on + 1)
    if mode == DELAY_LINEAR:
        moments[1:] -= 2 * fractions[None, :]
    return moments


def read_bursts(layout, beam, subband, slot, rows):
    """(address, beats) of the read bursts of rows consecutive slots from slot."""
    width = layout.sb_channels
    region = layout.address(beam, subband, 0)
    size = layout.depth * width
    offset = slot * width
    remaining = rows * width
    out = []
    while remaining > 0:
        end = min(offset + remaining, size)
        address = region + offset
        while address < region + end:
            stop = min(region + end, (address // BURST_BYTES + 1) * BURST_BYTES)
            out.append((address, (stop - address) // BEAT_BYTES))
            address = stop
        remaining -= end - offset
        offset = 0
    return out


def median_value(v_values):
    """Median estimate M of the histogram rule; v_values are Python ints."""
    counts = [0] * HIST_BINS
    for v in v_values:
        counts[histogram_bin(v)] += 1
    need = (len(v_values) + 1) // 2
    total = 0
    for m in range(HIST_BINS):
        total += counts[m]
        if total >= need:
            b = m + HIST_OFFSET
            return (2 + b % 2) << (b // 2 - 1)
    return 0


def histogram_bin(v):
    if v <= 0:
        return 0
    e = v.bit_length() - 1
    h = (v >> (e - 1)) & 1 if e >= 1 else 0
    return min(HIST_BINS - 1, max(0, 2 * e + h - HIST_OFFSET))


class SubbandResult:
    """Exact outputs of one subband and what the checker may accept."""

    def __init__(self):
        self.f = 0
        self.q = 0
        self.p = 0
        self.t = 0
        self.n = 0
        self.x = 0
        # X_j, so that W = on + tail
        self.tail = 0
        self.flags = 0
        # flags the block may add or leave out, because timing decides them
        self.free_flags = 0
        # when set, F, Q, n and x are not predicted (the data are not trusted)
        self.values_free = False
        # F <= 0 or Q = 0: NEG when the subband carries no other flag
        self.neg = False

    def to_json(self):
        return {
            "f": str(self.f),
            "q": str(self.q),
            "p": str(self.p),
            "t": str(self.t),
            "n": self.n,
            "x": self.x,
            "tail": self.tail,
            "flags": self.flags,
            "free_flags": self.free_flags,
            "values_free": self.values_free,
            "neg": self.neg,
        }

    def settle_neg(self):
        """NEG goes only to a subband without another flag."""
        if not self.neg:
            return
        if self.flags == 0 and self.free_flags == 0:
            self.flags |= FLAG_NEG
        elif self.flags == 0:
            self.free_flags |= FLAG_NEG

    def settle_arrival(self, on, edge, mode):
        """ARRIVAL once every other flag is known; it stays open while a free
        flag could still leave the subband unmeasured."""
        if not arrival_rule(self.f, self.q, self.t, on, edge, mode):
            return
        if self.flags & FLAGS_UNMEASURED:
            return
        if self.free_flags & FLAGS_UNMEASURED:
            self.free_flags |= FLAG_ARRIVAL
        else:
            self.flags |= FLAG_ARRIVAL


def integrate_subband(bank, beam, cand, window, delays, sb, rows, fractions=None):
    """Exact F, Q, P, T, n, x and MASKED of one subband from the ring rows.

    rows(r) returns the samples of absolute row r as a uint8 array. F has 8
    fractional bits in both delay modes. fractions defaults to f_k of the
    bank's delay mode at the candidate's DM. The on-pulse width is W_j, the
    entry's on plus the subband's tail.
    """
    width = bank.sb_channels
    ch0 = sb * width
    chans = np.arange(ch0, ch0 + width)
    d = delays[ch0:ch0 + width].astype(np.int64)
    big_n = window.n_off
    tail = bank_tail(bank, window, sb)
    on = window.on + tail
    mode = delay_mode_of(bank)
    extra = extra_rows(mode)
    if fractions is None:
        fractions = channel_fractions(bank, cand.dm)
    frac = np.asarray(fractions[ch0:ch0 + width], dtype=np.int64)
    res = SubbandResult()
    res.tail = tail

    span_first = int(d.min()) - window.pre - window.guard
    span_last = int(d.max()) + on + extra + window.guard + window.post - 1
    block = np.stack([rows(seq_add(cand.seq, off)) for off in range(span_first, span_last + 1)])
    block = block[:, ch0:ch0 + width].astype(np.int64)

    def gather(offsets):
        # offsets are p values, rows are s + d_k + p
        idx = d[None, :] + np.asarray(offsets, dtype=np.int64)[:, None] - span_first
        return block[idx, np.arange(width)[None, :]]

    on_rows = gather(range(0, on + extra))
    s_on = (on_weights(mode, on, frac) * on_rows).sum(axis=0)
    moment = (moment_weights(mode, on, frac) * on_rows).sum(axis=0)
    post = on + extra + window.guard
    off_p = list(range(-(window.guard + window.pre), -window.guard)) + list(
        range(post, post + window.post))
    off = gather(off_p)
    s_1 = off.sum(axis=0)
    s_2 = (off * off).sum(axis=0)
    h = frac * ((1 << DFRAC) - frac)

    v = [int(big_n) * int(a) - int(b) * int(b) for a, b in zip(s_2, s_1)]
    x = [int(big_n) * int(a) - (1 << DFRAC) * int(on) * int(b) for a, b in zip(s_on, s_1)]

    static = bank.mask[chans]
    keep = [k for k in range(width) if not static[k]]
    if keep:
        med = median_value([v[k] for k in keep])
        keep = [k for k in keep if 256 * v[k] <= bank.mask_mult * med]
    res.n = len(keep)
    if res.n == 0:
        res.flags |= FLAG_MASKED
        res.x = 0
        return res

    group = (ch0 + np.arange(width)) // GAIN_GROUP
    gains = bank.gain[beam * bank.build.gain_groups + group]
    res.f = sum(int(gains[k]) * x[k] for k in keep)
    res.q = sum(int(gains[k]) ** 2 * v[k] for k in keep)
    res.p = sum(int(gains[k]) ** 2 * v[k] * int(h[k]) for k in keep)
    res.t = int(big_n) * sum(int(gains[k]) * int(moment[k]) for k in keep)
    lsum = sum(int(bank.logfreq[ch0 + k]) for k in keep)
    res.x = (2 * lsum + res.n) // (2 * res.n)
    res.neg = res.f <= 0 or res.q == 0
    return res


# fit

def on_width(window, sb=None):
    """W of a subband: the entry's on plus the subband's own tail X_j."""
    return window.on + (int(getattr(sb, "tail", 0)) if sb is not None else 0)


def variance_term(q, p, window, tail=0):
    """U = 2^15 W (N + W) Q - N P, exact, with W = on + tail."""
    big_n = window.n_off
    w_on = window.on + tail
    return (1 << 15) * w_on * (big_n + w_on) * int(q) - big_n * int(p)


def log_domain(sb, window):
    """y and w of a subband from its exact F, Q, P, N, W and n, in float64;
    W takes the subband's tail."""
    big_n = window.n_off
    u = variance_term(sb.q, getattr(sb, "p", 0), window, int(getattr(sb, "tail", 0)))
    y = math.log2(sb.f) - DFRAC - math.log2(big_n) - math.log2(sb.n)
    # large integers lose nothing worth mentioning through float here
    w = (sb.f * math.log(2)) ** 2 * (big_n - 1) / (2.0 * u) if u > 0 else 0.0
    return y, w


class FitResult:
    def __init__(self):
        self.singular = False
        self.count = 0
        self.index = 0.0
        self.error = 0.0
        self.curvature = 0.0
        self.amplitude = 0.0
        self.chi2 = 0.0
        self.det = 0.0
        # the determinant lies so close to the threshold that either verdict is accepted
        self.singular_free = False
        self.max_weight = 0.0

    def to_json(self):
        return dict(self.__dict__)


def normalized_determinant(x, w, mode):
    sw = w.sum()
    mean = (w * x).sum() / sw
    dx = x - mean
    m2 = (w * dx ** 2).sum() / sw
    if mode == 0:
        return m2
    m3 = (w * dx ** 3).sum() / sw
    m4 = (w * dx ** 4).sum() / sw
    return m2 * m4 - m3 * m3 - m2 ** 3


WEIGHT_FLOOR = 2.0 ** -31


def wls_fit(x, y, w, mode, det_thresh):
    """NumPy float64 weighted least-squares fit with the SINGULAR rule.

    A subband whose weight is below 2^-31 of the largest is counted but
    adds nothing to the sums."""
    res = FitResult()
    x = np.asarray(x, dtype=np.float64)
    y = np.asarray(y, dtype=np.float64)
    w = np.asarray(w, dtype=np.float64)
    res.count = len(x)
    res.max_weight = float(w.max()) if len(w) else 0.0
    need = 3 if mode else 2
    if res.count < need:
        res.singular = True
        return res
    keep = w >= WEIGHT_FLOOR * w.max()
    x, y, w = x[keep], y[keep], w[keep]
    if len(x) < need:
        res.singular = True
        return res
    res.det = float(normalized_determinant(x, w, mode))
    threshold = det_thresh / 2.0 ** 32
    if abs(res.det - threshold) <= 1e-3 * max(threshold, 1e-300):
        res.singular_free = True
    if res.det < threshold or res.det <= 0:
        res.singular = True
        if not res.singular_free:
            return res
    # centred design, moved back to x = 0 afterwards
    mean = (w * x).sum() / w.sum()
    dx = x - mean
    cols = [np.ones_like(dx), dx] + ([dx * dx] if mode else [])
    design = np.stack(cols, axis=1)
    normal = design.T @ (w[:, None] * design)
    rhs = design.T @ (w * y)
    cov_c = np.linalg.inv(normal)
    beta_c = cov_c @ rhs
    # y = a' + b' dx + c' dx^2 with dx = x - mean
    if mode:
        jac = np.array([[1.0, -mean, mean * mean], [0.0, 1.0, -2.0 * mean], [0.0, 0.0, 1.0]])
    else:
        jac = np.array([[1.0, -mean], [0.0, 1.0]])
    beta = jac @ beta_c
    cov = jac @ cov_c @ jac.T
    resid = y - design @ beta_c
    res.amplitude = float(beta[0])
    res.index = float(beta[1])
    res.curvature = float(beta[2]) if mode else 0.0
    res.error = float(math.sqrt(max(cov[1, 1], 0.0)))
    res.chi2 = float((w * resid * resid).sum())
    return res


def fit_subbands(subbands, window, mode, det_thresh):
    """Fit the subbands whose only flag, if any, is ARRIVAL."""
    x, y, w = [], [], []
    for sb in subbands:
        if sb.flags & ~FLAG_ARRIVAL:
            continue
        yy, ww = log_domain(sb, window)
        x.append(sb.x / 2.0 ** LOGFREQ_FRAC)
        y.append(yy)
        w.append(ww)
    return wls_fit(x, y, w, mode, det_thresh)


# arrival and DM fit

def arrival_rule(f, q, t, on, edge, mode):
    """ARRIVAL of a subband with these exact F, Q and T, before the other flags.

    edge is the bank's EDGE register of the window entry (8 fractional bits).
    The caller still has to leave out subbands with GAP, RACE, RDERR, MASKED
    or TABLE, as SubbandResult.settle_arrival does."""
    if f <= 0 or q == 0:
        return False
    if on == 1 or (mode == DELAY_LINEAR and on <= 2):
        return True
    return (1 << EDGE_FRAC) * abs(t) > ((1 << EDGE_FRAC) * on - 2 * edge) * f


def measured(flags, f, q):
    return not flags & FLAGS_UNMEASURED and f > 0 and q > 0


def arrival_terms(f, q, p, window, tail=0):
    """U_T = 2^15 W Q - 3 P and A = N (W^2 - 1) U_T / 6, A in float64."""
    on = window.on + tail
    big_n = window.n_off
    u_t = (1 << 15) * on * int(q) - 3 * int(p)
    return u_t, float(big_n * (on * on - 1) * u_t) / 6.0


def arrival(sb, window, flags=None):
    """(tau, w_tau, err_tau) in float64 from the exact T, F, Q, P, N and W.

    All three are 0 for W = 1 and for a subband that is not measured; flags
    defaults to sb.flags. W takes the subband's tail."""
    flags = sb.flags if flags is None else flags
    f, q, p, t = int(sb.f), int(sb.q), int(getattr(sb, "p", 0)), int(sb.t)
    tail = int(getattr(sb, "tail", 0))
    if window.on + tail < 2 or not measured(flags, f, q):
        return 0.0, 0.0, 0.0
    tau = t / (2 * f)
    _, a_term = arrival_terms(f, q, p, window, tail)
    b_term = 2.0 * tau * tau * float(variance_term(q, p, window, tail))
    weight = (window.n_off - 1) * float(f) ** 2 / (a_term + b_term)
    return tau, weight, 1.0 / math.sqrt(weight)


class DmFitResult:
    def __init__(self):
        self.singular = False
        self.singular_free = False
        self.count = 0
        self.offset = 0.0
        self.error = 0.0
        self.arrival = 0.0
        self.arrival_error = 0.0
        self.chi2 = 0.0
        self.det = 0.0
        self.max_weight = 0.0

    def to_json(self):
        return dict(self.__dict__)


def dm_fit(r, tau, w, on, det_thresh):
    """Weighted fit tau = a + b r in float64 with the DM_SINGULAR rule.

    r in rows per DM code, tau the arrivals moved by half their tails, w the
    arrival weights. Gives the DM offset b, its
    error sqrt(1 / S_rr), the arrival offset on / 2 + a, its error
    sqrt(1 / S_w + m_r^2 / S_rr) and the chi-square."""
    res = DmFitResult()
    r = np.asarray(r, dtype=np.float64)
    tau = np.asarray(tau, dtype=np.float64)
    w = np.asarray(w, dtype=np.float64)
    res.count = len(r)
    if res.count < 2:
        res.singular = True
        return res
    res.max_weight = float(w.max())
    keep = w >= WEIGHT_FLOOR * w.max()
    r, tau, w = r[keep], tau[keep], w[keep]
    s_w = w.sum()
    m_r = (w * r).sum() / s_w
    dr = r - m_r
    s_rr = (w * dr * dr).sum()
    res.det = float(s_rr / s_w)
    threshold = det_thresh / 2.0 ** 32
    if abs(res.det - threshold) <= 1e-3 * max(threshold, 1e-300):
        res.singular_free = True
    if len(r) < 2 or res.det < threshold or res.det <= 0:
        res.singular = True
        if not res.singular_free or res.det <= 0:
            return res
    m_tau = (w * tau).sum() / s_w
    slope = (w * dr * (tau - m_tau)).sum() / s_rr
    intercept = m_tau - slope * m_r
    resid = tau - intercept - slope * r
    res.offset = float(slope)
    res.error = float(math.sqrt(1.0 / s_rr))
    res.arrival = float(0.5 * on + intercept)
    res.arrival_error = float(math.sqrt(1.0 / s_w + m_r * m_r / s_rr))
    res.chi2 = float((w * resid * resid).sum())
    return res


def dm_fit_subbands(subbands, window, ref_delay, delay_mode, det_thresh, flags=None):
    """DM fit over the subbands with no flag at all, in float64.

    ref_delay holds the bank's REF_DELAY per subband (20 fractional bits).
    flags, when given, overrides the flags of each subband (for example
    those a record shows). Each arrival is fitted as tau + X_j / 2. Nearest
    mode gives zeros, count 0 and DM_SINGULAR clear."""
    if delay_mode != DELAY_LINEAR:
        return DmFitResult()
    r, tau, w = [], [], []
    for j, sb in enumerate(subbands):
        sb_flags = sb.flags if flags is None else flags[j]
        if sb_flags:
            continue
        t, weight, _ = arrival(sb, window, sb_flags)
        r.append(int(ref_delay[j]) / float(1 << CONST_FRAC))
        tau.append(t + 0.5 * int(getattr(sb, "tail", 0)))
        w.append(weight)
    return dm_fit(r, tau, w, window.on, det_thresh)


def fixed_signed(value, frac, bits=32, symmetric=False):
    """Rounded and saturated; a symmetric field never takes its most negative value."""
    raw = int(round(value * (1 << frac)))
    low = -(1 << (bits - 1)) + int(symmetric)
    return max(low, min((1 << (bits - 1)) - 1, raw))


def fixed_unsigned(value, frac, bits=32):
    raw = int(round(value * (1 << frac)))
    return max(0, min((1 << bits) - 1, raw))


# records

def record_word0(kind, epoch, wcode, tag, seq):
    return (kind << 60) | ((epoch & 0xFF) << 52) | ((wcode & 0xF) << 48) | (
        (tag & 0xFFFF) << 32) | (seq & SEQ_MASK)


def record_word1(dm, beam, reason, flags, count, snr, delay_mode=DELAY_NEAREST,
                 dm_singular=False):
    return ((dm & 0xFFFF) << 48) | ((beam & 0x3F) << 42) | ((reason & 0xF) << 38) | (
        (flags & 0xFF) << 30) | ((count & 0x7F) << 23) | ((delay_mode & 1) << 22) | (
        int(bool(dm_singular)) << 21) | (snr & 0xFFFF)


def unpack_word1(word):
    return {
        "dm": (word >> 48) & 0xFFFF,
        "beam": (word >> 42) & 0x3F,
        "reason": (word >> 38) & 0xF,
        "flags": (word >> 30) & 0xFF,
        "count": (word >> 23) & 0x7F,
        "delay_mode": (word >> 22) & 1,
        "dm_singular": (word >> 21) & 1,
        "reserved": (word >> 16) & 0x1F,
        "snr": word & 0xFFFF,
    }


def unpack_word0(word):
    return {
        "type": (word >> 60) & 0xF,
        "epoch": (word >> 52) & 0xFF,
        "wcode": (word >> 48) & 0xF,
        "tag": (word >> 32) & 0xFFFF,
        "seq": word & SEQ_MASK,
    }


def unpack_result(words):
    """Fields of result words 2 to 6, scaled, with the raw integers beside them.

    raw holds index, error, curvature and amplitude; dm_raw holds DM offset,
    its error, arrival offset, its error and DM chi-square."""
    w2, w3, w4 = words[2], words[3], words[4]
    out = {
        "index": to_signed(w2 >> 32, 32) / 2.0 ** RES_FRAC,
        "error": (w2 & SEQ_MASK) / 2.0 ** RES_FRAC,
        "curvature": to_signed(w3 >> 32, 32) / 2.0 ** RES_FRAC,
        "amplitude": to_signed(w3 & SEQ_MASK, 32) / 2.0 ** RES_FRAC,
        "chi2": ((w4 >> 32) & SEQ_MASK) / 2.0 ** CHI_FRAC,
        "chi2_raw": (w4 >> 32) & SEQ_MASK,
        "dm_count": (w4 >> 24) & 0xFF,
        "dm_chi2": (w4 & 0xFFFFFF) / 2.0 ** CHI_FRAC,
        "dm_chi2_raw": w4 & 0xFFFFFF,
        # word 4 has no reserved bits left
        "reserved": 0,
        "raw": (w2 >> 32, w2 & SEQ_MASK, w3 >> 32, w3 & SEQ_MASK),
    }
    if len(words) >= RESULT_WORDS:
        w5, w6 = words[5], words[6]
        out.update({
            "dm_offset": to_signed(w5 >> 32, 32) / 2.0 ** RES_FRAC,
            "dm_error": (w5 & SEQ_MASK) / 2.0 ** RES_FRAC,
            "arrival": to_signed(w6 >> 32, 32) / 2.0 ** RES_FRAC,
            "arrival_error": (w6 & SEQ_MASK) / 2.0 ** RES_FRAC,
            "dm_raw": (w5 >> 32, w5 & SEQ_MASK, w6 >> 32, w6 & SEQ_MASK, w4 & 0xFFFFFF),
        })
    return out


def pack_result(fit, dm):
    """Result words 2 to 6 of a FitResult and a DmFitResult, rounded and
    saturated as the record holds them; singular fits give zeros."""
    if fit.singular:
        w2 = w3 = chi2 = 0
    else:
        w2 = ((fixed_signed(fit.index, RES_FRAC) & SEQ_MASK) << 32) | fixed_unsigned(
            fit.error, RES_FRAC)
        w3 = ((fixed_signed(fit.curvature, RES_FRAC) & SEQ_MASK) << 32) | (
            fixed_signed(fit.amplitude, RES_FRAC) & SEQ_MASK)
        chi2 = fixed_unsigned(fit.chi2, CHI_FRAC)
    if dm.singular:
        w5 = w6 = dm_chi2 = 0
    else:
        w5 = ((fixed_signed(dm.offset, RES_FRAC) & SEQ_MASK) << 32) | fixed_unsigned(
            dm.error, RES_FRAC)
        w6 = ((fixed_signed(dm.arrival, RES_FRAC) & SEQ_MASK) << 32) | fixed_unsigned(
            dm.arrival_error, RES_FRAC)
        dm_chi2 = fixed_unsigned(dm.chi2, CHI_FRAC, DMCHI_BITS)
    w4 = (chi2 << 32) | ((dm.count & 0xFF) << 24) | dm_chi2
    return [w2, w3, w4, w5, w6]


def unpack_vector_subband(words):
    """Fields of one subband of a vector record from its seven words: F, Q,
    flags, n, x, P, T (exact integers), tau and err_tau (rows) and their raw
    fields tau_raw and err_raw. reserved collects every bit that must be 0."""
    w0, w1, w2 = words[:3]
    out = {
        "f": to_signed(w0, 64),
        "q": w1 | (((w2 >> 48) & 0xFFFF) << 64),
        "flags": (w2 >> 40) & 0xFF,
        "n": (w2 >> 16) & 0x7FF,
        "x": to_signed(w2 & 0xFFFF, 16),
        "reserved": (w2 >> 27) & 0x1FFF,
    }
    if len(words) >= 5:
        w3, w4 = words[3:5]
        out["p"] = w3 | ((w4 & ((1 << 30) - 1)) << 64)
        out["reserved"] |= (w4 >> 30) & 0x3FFFF
    if len(words) >= VEC_SB_WORDS:
        w4, w5, w6 = words[4:7]
        out["t"] = to_signed((((w4 >> 48) & 0xFFFF) << 64) | w5, 80)
        out["tau_raw"] = to_signed(w6 >> 32, 32)
        out["err_raw"] = w6 & SEQ_MASK
        out["tau"] = out["tau_raw"] / 2.0 ** TAU_FRAC
        out["err_tau"] = out["err_raw"] / 2.0 ** RES_FRAC
    return out


def pack_vector_subband(sb, tau=0.0, err_tau=0.0):
    """The seven vector words of a subband, with tau and err_tau in rows."""
    mask64 = (1 << 64) - 1
    t = int(sb.t) & ((1 << 80) - 1)
    q = int(sb.q)
    p = int(getattr(sb, "p", 0))
    return [
        int(sb.f) & mask64,
        q & mask64,
        ((q >> 64) << 48) | ((sb.flags & 0xFF) << 40) | ((sb.n & 0x7FF) << 16) | (sb.x & 0xFFFF),
        p & mask64,
        ((t >> 64) << 48) | (p >> 64),
        t & mask64,
        ((fixed_signed(tau, TAU_FRAC, symmetric=True) & SEQ_MASK) << 32)
        | fixed_unsigned(err_tau, RES_FRAC),
    ]


def vector_words(subbands):
    """Length in words of the vector record of a job with this many subbands."""
    return 1 + VEC_SB_WORDS * subbands


def delay_constant(freq, top, dm_unit, row_seconds):
    """Cold-plasma delay per DM code in rows, relative to the band top."""
    k_dm = 4.148808e-3  # seconds GHz^2 per pc cm^-3
    return k_dm * dm_unit * (freq ** -2 - top ** -2) / row_seconds
