"""Seeded stimulus: bank tables, dynamic spectra with dispersed bursts,
and spectrum packets."""

import math

import numpy as np
from scipy.special import log_ndtr, ndtr

import hvf_model as m

ROW_SECONDS = 131.072e-6
BAND_LOW = 1.2
BAND_HIGH = 1.5
FWHM_SIGMA = 2.0 * math.sqrt(2.0 * math.log(2.0))


class Tables:
    """Contents of one bank, as the host would load them."""

    def __init__(self, build, subbands, sb_channels, seed=1, f_ref=None, dm_unit=1.0,
                 gain=256, gain_spread=0, mask_mult=4 * 256, det_thresh=1, fit_mode=0,
                 c_max_scale=1.0, delay_mode=m.DELAY_NEAREST):
        rng = np.random.default_rng(seed)
        self.build = build
        self.subbands = subbands
        self.sb_channels = sb_channels
        self.channels = subbands * sb_channels
        channels = self.channels
        # channel 0 at the top of the band
        step = (BAND_HIGH - BAND_LOW) / channels
        self.freq = BAND_HIGH - (np.arange(channels) + 0.5) * step
        self.f_ref = f_ref if f_ref is not None else 0.5 * (BAND_LOW + BAND_HIGH)
        rows_per_dm = m.delay_constant(self.freq, BAND_HIGH, dm_unit, ROW_SECONDS)
        self.delay = np.round(rows_per_dm * (1 << m.CONST_FRAC)).astype(np.int64)
        if self.delay.max() >= 1 << 24:
            raise ValueError("delay constants do not fit 24 bits; lower dm_unit")
        self.c_max = min((1 << 24) - 1, int(round(int(self.delay.max()) * c_max_scale)))
        self.logfreq = np.round(np.log2(self.freq / self.f_ref) * (1 << m.LOGFREQ_FRAC)).astype(np.int64)
        groups = build.gain_groups
        base = np.full(m.BEAMS * groups, gain, dtype=np.int64)
        if gain_spread:
            base += rng.integers(-gain_spread, gain_spread + 1, size=base.shape)
        self.gain = np.clip(base, 0, 0xFFFF)
        self.mask = np.zeros(channels, dtype=bool)
        self.mask_mult = mask_mult
        self.det_thresh = det_thresh
        self.fit_mode = fit_mode
        self.delay_mode = delay_mode
        self.windows = [(0, 0, 0, 0)] * m.WINDOW_CODES
        # boxcar width and edge margin per entry, None for the host's default
        self.widths = [None] * m.WINDOW_CODES
        self.edges = [None] * m.WINDOW_CODES
        self.ref_delay = None
        self.tails = [0] * m.WINDOW_CODES
        self.scale = [0] * subbands
        # TAIL and SCALE are loaded only once a test sets them, so older cases write what they did
        self.tails_loaded = False

    def set_window(self, code, on, pre, post, guard, width=None, edge=None):
        """width is the boxcar the entry serves (on when not given), edge the
        EDGE register when a test sets it."""
        self.windows[code] = (on, pre, post, guard)
        self.widths[code] = width
        self.edges[code] = edge

    def set_tails(self, tails=None, scale=None):
        """TAIL per window entry and SCALE per subband (16 fractional bits)."""
        if tails is not None:
            self.tails = [int(t) for t in tails]
        if scale is not None:
            self.scale = [int(v) for v in scale]
        self.tails_loaded = True

    def scatter_scale(self, alpha=4.0):
        """SCALE of a scattering law f^-alpha, (f_low / f_j)^alpha at the mean
        frequency of each subband, rounded."""
        centres = self.freq.reshape(-1, self.sb_channels).mean(axis=1)
        ratio = (centres.min() / centres) ** alpha
        return [min(m.SCALE_ONE, int(round(v * m.SCALE_ONE))) for v in ratio]

    def subband_tails(self, code):
        """X_j of every subband for window entry code."""
        return [m.subband_tail(self.tails[code], s) for s in self.scale]

    def edge(self, code):
        """EDGE of an entry: half the boxcar width, plus a row in linear mode."""
        if self.edges[code] is not None:
            return self.edges[code]
        width = self.widths[code] if self.widths[code] is not None else self.windows[code][0]
        rows = 1 << m.EDGE_FRAC
        return min(0xFFFF, (rows * width) // 2 + rows * m.extra_rows(self.delay_mode))

    def ref_delays(self):
        """REF_DELAY per subband: the mean of its channels' constants, rounded."""
        if self.ref_delay is not None:
            return [int(r) for r in self.ref_delay]
        width = self.sb_channels
        sums = self.delay[:self.channels].reshape(-1, width).sum(axis=1)
        return [int((int(total) + width // 2) // width) for total in sums]

    def apb_writes(self, bank_index):
        """(address, data) pairs that load this bank."""
        base = m.BANK_BASE[bank_index]
        out = []
        for k in range(self.channels):
            out.append((base + m.TBL_DELAY + 4 * k, int(self.delay[k])))
        for i in range(self.channels // 2):
            lo = int(self.logfreq[2 * i]) & 0xFFFF
            hi = int(self.logfreq[2 * i + 1]) & 0xFFFF
            out.append((base + m.TBL_LOGFREQ + 4 * i, lo | (hi << 16)))
        groups = self.build.gain_groups
        used = (self.channels + m.GAIN_GROUP - 1) // m.GAIN_GROUP
        for beam in range(m.BEAMS):
            for g in range(0, used, 2):
                e = beam * groups + g
                lo = int(self.gain[e])
                hi = int(self.gain[e + 1]) if g + 1 < groups else 0
                out.append((base + m.TBL_GAIN + 2 * e, lo | (hi << 16)))
        for i in range(self.channels // 32):
            word = 0
            for n in range(32):
                word |= int(self.mask[32 * i + n]) << n
            out.append((base + m.TBL_MASK + 4 * i, word))
        out.append((base + m.TBL_CHANNELS, self.channels))
        out.append((base + m.TBL_SUBBANDS, self.subbands))
        out.append((base + m.TBL_SB_CHANNELS, self.sb_channels))
        out.append((base + m.TBL_C_MAX, self.c_max))
        out.append((base + m.TBL_FIT_MODE, self.fit_mode))
        out.append((base + m.TBL_MASK_MULT, self.mask_mult))
        out.append((base + m.TBL_DET_THRESH, self.det_thresh))
        out.append((base + m.TBL_DELAY_MODE, self.delay_mode))
        for code, (on, pre, post, guard) in enumerate(self.windows):
            out.append((base + m.TBL_WINDOW + 8 * code, on | (pre << 16)))
            out.append((base + m.TBL_WINDOW + 8 * code + 4, post | (guard << 16)))
        for code in range(m.WINDOW_CODES):
            out.append((base + m.TBL_EDGE + 4 * code, self.edge(code)))
        for j, ref in enumerate(self.ref_delays()):
            out.append((base + m.TBL_REF_DELAY + 4 * j, ref))
        if self.tails_loaded:
            for code, tail in enumerate(self.tails):
                out.append((base + m.TBL_TAIL + 4 * code, tail))
            for j, scale in enumerate(self.scale):
                out.append((base + m.TBL_SCALE + 4 * j, scale))
        return out

    def set_constants(self, constants):
        """Delay constants of the host's own choosing, with C_MAX their largest."""
        self.delay = np.asarray(constants, dtype=np.int64)
        self.c_max = int(self.delay.max())

    def delays(self, dm):
        """Whole-row delays i_k of the bank's delay mode, and D."""
        big_d = m.largest_delay(dm, self.c_max, self.delay_mode)
        if self.delay_mode == m.DELAY_LINEAR:
            shift = m.CONST_FRAC - m.DFRAC
            raw = (dm * self.delay + (1 << (shift - 1))) >> shift
            return np.minimum(raw, m.largest_delay8(dm, self.c_max)) >> m.DFRAC, big_d
        raw = (dm * self.delay + (1 << (m.CONST_FRAC - 1))) >> m.CONST_FRAC
        return np.minimum(raw, big_d), big_d

    def arrivals(self, dm):
        """The table's delay m c_k / 2^20 of every channel, in rows."""
        return dm * self.delay / float(1 << m.CONST_FRAC)


class Burst:
    """A pulse per channel.  The row placement puts a flat pulse of on rows
    at whole-row delays.  The box and gauss placements put the pulse at the
    channel's exact arrival and integrate it over each row: a box of on rows,
    or a Gaussian of the given FWHM centred on the middle of those on rows.
    Here on is the pulse's own width, which may be less than the window's.

    scattering, when given, holds a time scale in rows per channel: the box
    or Gaussian is convolved with a one-sided exponential of that scale."""

    def __init__(self, beam, seq, dm, window_code, amplitude, delays, on, placement="row",
                 arrivals=None, fwhm=None, scattering=None):
        self.beam = beam
        self.seq = seq
        self.dm = dm
        self.window_code = window_code
        self.amplitude = amplitude  # per channel, in sample units per row
        self.delays = delays
        self.on = on
        self.placement = placement
        self.arrivals = arrivals
        self.fwhm = fwhm
        self.scattering = None
        if scattering is not None:
            if placement == "row":
                raise ValueError("a scattered burst needs the box or gauss placement")
            self.scattering = np.broadcast_to(np.asarray(scattering, dtype=np.float64),
                                              np.shape(arrivals)).copy()
        # true DM minus the candidate's DM code, and the start at zero delay
        self.dm_offset = 0.0
        self.lead = 0.0

    def centres(self):
        """Centroid of the pulse in every channel, in rows after the burst's sequence."""
        if self.scattering is None:
            return self.arrivals + 0.5 * self.on
        return self.arrivals + 0.5 * self.on + self.scattering

    def truth(self, tables):
        """The injected DM offset, the arrival after s at zero delay constant,
        and the fluence-weighted tau of every subband against its windows."""
        on = tables.windows[self.window_code][0]
        if tables.delay_mode == m.DELAY_LINEAR:
            shift = m.CONST_FRAC - m.DFRAC
            d8 = (self.dm * tables.delay + (1 << (shift - 1))) >> shift
            starts = np.minimum(d8, m.largest_delay8(self.dm, tables.c_max)) / 256.0
        else:
            starts = tables.delays(self.dm)[0].astype(np.float64)
        offsets = self.centres() - starts - 0.5 * on
        weights = np.abs(np.asarray(self.amplitude, dtype=np.float64))
        weights = np.broadcast_to(weights, offsets.shape).reshape(-1, tables.sb_channels)
        offsets = offsets.reshape(-1, tables.sb_channels)
        tau = (weights * offsets).sum(axis=1) / weights.sum(axis=1)
        return {
            "mode": int(tables.delay_mode),
            "offset": float(self.dm_offset),
            "arrival": float(self.lead + 0.5 * self.on),
            "tau": [float(v) for v in tau],
        }

    def fluence(self):
        """Signal of every channel summed over all rows, in sample units."""
        return self.amplitude * self.on

    def signal(self, lag):
        """Signal of every channel in the row lag rows after the burst's sequence."""
        if self.placement == "row":
            p = lag - self.delays
            return np.where((p >= 0) & (p < self.on), self.amplitude, 0.0)
        start = self.arrivals
        if self.scattering is not None:
            return self.scattered(lag)
        if self.placement == "box":
            overlap = np.minimum(lag + 1.0, start + self.on) - np.maximum(float(lag), start)
            return self.amplitude * np.clip(overlap, 0.0, 1.0)
        sigma = self.fwhm / FWHM_SIGMA
        centre = start + 0.5 * self.on
        share = ndtr((lag + 1.0 - centre) / sigma) - ndtr((lag - centre) / sigma)
        return self.fluence() * share

    def scattered(self, lag):
        """Row lag of the pulse convolved with the exponential, integrated
        exactly over the row."""
        scale = self.scattering
        if self.placement == "box":
            start = self.arrivals
            rows = (box_integral(lag + 1.0 - start, scale) - box_integral(lag - start, scale)
                    - box_integral(lag + 1.0 - start - self.on, scale)
                    + box_integral(lag - start - self.on, scale))
            return self.amplitude * rows
        sigma = self.fwhm / FWHM_SIGMA
        centre = self.arrivals + 0.5 * self.on
        share = (exgauss_cdf(lag + 1.0 - centre, sigma, scale)
                 - exgauss_cdf(lag - centre, sigma, scale))
        return self.fluence() * share


def box_integral(x, scale):
    """Integral from 0 to x of a unit step convolved with a unit-area
    exponential of this time scale: x - scale (1 - e^(-x / scale)) for x > 0."""
    x = np.asarray(x, dtype=np.float64)
    scale = np.asarray(scale, dtype=np.float64)
    pos = np.maximum(x, 0.0)
    safe = np.where(scale > 0, scale, 1.0)
    decayed = pos - safe * -np.expm1(-pos / safe)
    return np.where(scale > 0, decayed, pos)


def exgauss_cdf(x, sigma, scale):
    """CDF at x of a zero-mean Gaussian convolved with a one-sided
    exponential, taken in the log domain so that the far side does not overflow."""
    x = np.asarray(x, dtype=np.float64)
    scale = np.asarray(scale, dtype=np.float64)
    plain = ndtr(x / sigma)
    safe = np.where(scale > 0, scale, 1.0)
    tail = np.exp(-x / safe + sigma * sigma / (2.0 * safe * safe)
                  + log_ndtr(x / sigma - sigma / safe))
    return np.where(scale > 0, plain - tail, plain)


def scattering_times(tables, tau_ref):
    """Scattering time of every channel, tau_ref (f_low / f)^4 rows, with
    f_low the lowest channel frequency."""
    return tau_ref * (tables.freq.min() / tables.freq) ** 4


def offset_limit(tables, window, width, clearance=1.0):
    """Largest DM offset, in DM codes, that keeps a pulse of this width centred
    in its window at least clearance rows from either edge in every channel.
    Nearest mode gives up half a row to the rounding of the delays."""
    on = window[0]
    rounding = 0.5 if tables.delay_mode == m.DELAY_NEAREST else 2.0 ** -9
    slack = 0.5 * (on - width) - clearance - rounding
    largest = int(tables.delay.max()) / float(1 << m.CONST_FRAC)
    if slack <= 0 or largest <= 0:
        return 0.0
    return slack / largest


def offset_burst(tables, beam, seq, dm, wcode, amplitude, width, offset=0.0, placement="box",
                 fwhm=None, lead=None, tau_ref=None):
    """A burst at DM dm + offset, centred in the window of entry wcode at the
    candidate's DM code unless lead (rows from the delay to the pulse start)
    places it elsewhere, for example on an edge. tau_ref, when given,
    scatters it with that time scale at the lowest frequency."""
    on = tables.windows[wcode][0]
    if lead is None:
        lead = 0.5 * (on - width)
    delays, _ = tables.delays(dm)
    arrivals = (dm + offset) * tables.delay / float(1 << m.CONST_FRAC) + lead
    scattering = None if tau_ref is None else scattering_times(tables, tau_ref)
    burst = Burst(beam, seq, dm, wcode, amplitude, delays, width, placement=placement,
                  arrivals=arrivals, fwhm=fwhm, scattering=scattering)
    burst.dm_offset = offset
    burst.lead = lead
    return burst


class Sky:
    """Noise and bursts of every beam, one row at a time."""

    def __init__(self, channels, seed, mean=64.0, sigma=4.0):
        self.channels = channels
        self.rng = np.random.default_rng(seed)
        self.mean = np.full((m.BEAMS, channels), mean) + self.rng.uniform(-8, 8, (m.BEAMS, channels))
        self.sigma = np.full((m.BEAMS, channels), sigma) * self.rng.uniform(0.8, 1.25, (m.BEAMS, channels))
        self.bursts = []

    def noisy(self, beam, channels, factor=8.0):
        self.sigma[beam, channels] *= factor

    def add_burst(self, burst):
        self.bursts.append(burst)

    def row(self, beam, seq):
        values = self.mean[beam] + self.sigma[beam] * self.rng.standard_normal(self.channels)
        for b in self.bursts:
            if b.beam != beam:
                continue
            values = values + b.signal(m.seq_diff(seq, b.seq))
        return np.clip(np.round(values), 0, 255).astype(np.uint8)


def power_law(tables, level, index, curvature=0.0):
    """Per-channel burst amplitude 2^(level + index x + curvature x^2)."""
    x = np.log2(tables.freq / tables.f_ref)
    return 2.0 ** (level + index * x + curvature * x * x)


def snr_level(tables, window, sigma, index, curvature, snr, subband_channels, width=None):
    """Level giving at least the wanted S/N in the weakest subband, for a
    pulse of width rows (the window's on when not given)."""
    x = np.log2(tables.freq / tables.f_ref)
    shape = 2.0 ** (index * x + curvature * x * x)
    per_sb = shape.reshape(-1, subband_channels).sum(axis=1)
    on, pre, post, _ = window
    big_n = pre + post
    noise = sigma * math.sqrt(on * subband_channels * (1 + on / big_n))
    need = snr * noise / ((on if width is None else width) * per_sb.min())
    return math.log2(need)


class Packet:
    def __init__(self, beam, seq, samples, kind="good", ptype=0xA, idle=0, write_error=False,
                 extra=0, cut=0, header_last_at=1, contested=False):
        self.beam = beam
        self.seq = seq & m.SEQ_MASK
        self.samples = samples
        self.kind = kind
        self.ptype = ptype
        self.idle = idle
        self.write_error = write_error
        self.extra = extra
        self.cut = cut
        self.header_last_at = header_last_at
        # written, or refused for lack of row-buffer space, as its timing decides
        self.contested = contested

    def beats(self):
        """(tdata, tlast) of every beat."""
        header = [((self.ptype & 0xF) << 28) | (self.beam & 0x3F), self.seq]
        if self.kind == "header_last":
            out = [(header[0], self.header_last_at == 0)]
            if self.header_last_at == 1:
                out.append((header[1], True))
            return out
        words = np.frombuffer(self.samples.tobytes(), dtype="<u4").tolist()
        if self.kind == "short":
            words = words[:len(words) - self.cut]
        elif self.kind == "long":
            words = words + [0x5A5A5A5A] * self.extra
        out = [(header[0], False), (header[1], False)]
        out += [(w, False) for w in words]
        out[-1] = (out[-1][0], True)
        return out
