"""Arrival sums, the ARRIVAL rule and the DM fit, written from the interface
specification for the full-traffic scoreboard and its self-test."""

import math
from fractions import Fraction

import numpy as np

import hvf_model as m

FLAG_ARRIVAL = 1 << 7
TBL_EDGE = 0xF100
TBL_TAIL = 0xF180
TBL_REF_DELAY = 0xF200
TBL_SCALE = 0xF300
EDGE_ENTRIES = 16
SCALE_ONE = 0x10000
SCALE_SHIFT = 16
RESULT_WORDS = 7
VEC_SB_WORDS = 7
T_BITS = 80
P_BITS = 94
TAU_FRAC = 16
DM_CHI_BITS = 24
DM_COUNT_LSB = 24
DM_SINGULAR_BIT = 21
# subband flags that keep a subband from being measured
UNMEASURED = m.FLAG_GAP | m.FLAG_RACE | m.FLAG_RDERR | m.FLAG_MASKED | m.FLAG_TABLE

TAU_REL = 2.0 ** -18
TAU_ABS = 2.0 ** -16
ERR_TAU_REL = 2.0 ** -12
ERR_TAU_ABS = 2.0 ** -16
DM_OFFSET_SHARE = 0.02
DM_ERROR_REL = 0.02
DM_LSB = 2.0 ** -16
DM_CHI_REL = 0.02
DM_CHI_ABS = 0.01
# the DM chi-square is held to its tolerance only while every arrival weight is below this
DM_CHI_WEIGHT_LIMIT = 2.0 ** 17
WEIGHT_FLOOR = 2.0 ** -31
# a determinant this close to the threshold may go either way
SINGULAR_MARGIN = 1e-3

FLAG_NAMES = ["GAP", "RACE", "RDERR", "MASKED", "NEG", "TABLE", "SINGULAR", "ARRIVAL"]


def flag_names(flags):
    out = [name for bit, name in enumerate(FLAG_NAMES) if flags >> bit & 1]
    return " ".join(out) if out else "none"


# bank tables

def edges_of(tables):
    return list(getattr(tables, "arrival_edge", None) or [0] * EDGE_ENTRIES)


def ref_delays_of(tables):
    return list(getattr(tables, "arrival_ref", None) or [0] * tables.build.subbands)


def tail_entries_of(tables):
    return list(getattr(tables, "arrival_tail", None) or [0] * EDGE_ENTRIES)


def scales_of(tables):
    return list(getattr(tables, "arrival_scale", None) or [0] * tables.build.subbands)


def subband_tail(tail, scale):
    """X_j, TAIL * SCALE_j / 2^16 rounded up."""
    return -((-tail * scale) >> SCALE_SHIFT)


def tails_of(tables, wcode):
    """X_j of every subband of the bank for window entry wcode."""
    tail = tail_entries_of(tables)[wcode]
    return [subband_tail(tail, s) for s in scales_of(tables)[:tables.subbands]]


def longest_tail(tables, wcode):
    """X_max, from the largest SCALE of the bank's subbands."""
    scales = scales_of(tables)[:tables.subbands]
    return subband_tail(tail_entries_of(tables)[wcode], max(scales) if scales else 0)


def decode(build, offset):
    """(kind, index) of an EDGE, TAIL, REF_DELAY or SCALE offset in a bank, or None."""
    if offset & 3:
        return None
    if TBL_EDGE <= offset < TBL_EDGE + 4 * EDGE_ENTRIES:
        return ("edge", (offset - TBL_EDGE) >> 2)
    if TBL_TAIL <= offset < TBL_TAIL + 4 * EDGE_ENTRIES:
        return ("tail", (offset - TBL_TAIL) >> 2)
    if TBL_REF_DELAY <= offset < TBL_REF_DELAY + 4 * build.subbands:
        return ("ref", (offset - TBL_REF_DELAY) >> 2)
    if TBL_SCALE <= offset < TBL_SCALE + 4 * build.subbands:
        return ("scale", (offset - TBL_SCALE) >> 2)
    return None


def refused_value(kind, data):
    """A write that must be refused for its value alone: a SCALE above 1.0."""
    return kind == "scale" and data > SCALE_ONE


def write(bank, kind, index, data):
    # a new list on every write, since a bank's frozen copies share its lists
    if kind == "edge":
        values = edges_of(bank)
        values[index] = data & 0xFFFF
        bank.arrival_edge = values
    elif kind == "tail":
        values = tail_entries_of(bank)
        values[index] = data & 0xFFFF
        bank.arrival_tail = values
    elif kind == "scale":
        values = scales_of(bank)
        values[index] = data & 0x1FFFF
        bank.arrival_scale = values
    else:
        values = ref_delays_of(bank)
        values[index] = data & 0xFFFFFF
        bank.arrival_ref = values


def table_writes(base, edges, ref_delays, tails=None, scales=None, refused=None):
    """Bank words of the arrival and tail tables; refused maps a subband to a SCALE
    above 1.0 written just before its own value."""
    out = [(base + TBL_EDGE + 4 * w, int(e) & 0xFFFF) for w, e in enumerate(edges)]
    out += [(base + TBL_REF_DELAY + 4 * j, int(r) & 0xFFFFFF) for j, r in enumerate(ref_delays)]
    if tails is not None:
        out += [(base + TBL_TAIL + 4 * w, int(t) & 0xFFFF) for w, t in enumerate(tails)]
    if scales is not None:
        for j, value in enumerate(scales):
            if refused and j in refused:
                out.append((base + TBL_SCALE + 4 * j, int(refused[j])))
            out.append((base + TBL_SCALE + 4 * j, int(value)))
    return out


def mean_constants(delay, subbands, sb_channels):
    """REF_DELAY as the host writes it: the rounded mean of each subband's constants."""
    out = []
    for j in range(subbands):
        total = int(np.asarray(delay[j * sb_channels:(j + 1) * sb_channels], dtype=np.int64).sum())
        out.append((2 * total + sb_channels) // (2 * sb_channels))
    return out


# exact sums

def moment_weights(mode, on, fractions):
    """t_k(p) for p = 0 to on + L - 1, one row per lag, one column per channel."""
    fractions = np.asarray(fractions, dtype=np.int64)
    full = 1 << m.DFRAC
    if mode != m.DELAY_LINEAR:
        lag = np.arange(on, dtype=np.int64)[:, None]
        return np.repeat(full * (2 * lag - on + 1), len(fractions), axis=1)
    out = np.zeros((on + 1, len(fractions)), dtype=np.int64)
    for p in range(on + 1):
        if p == 0:
            weight = full - fractions
        elif p == on:
            weight = fractions
        else:
            weight = np.full(len(fractions), full, dtype=np.int64)
        out[p] = weight * (2 * p - on + 1) - (2 * fractions if p >= 1 else 0)
    return out


class Sums:
    """Exact F, Q, P, T and n of one read subband."""

    def __init__(self, f, q, p, t, n):
        self.f = f
        self.q = q
        self.p = p
        self.t = t
        self.n = n


def subband_sums(tables, beam, cand, window, delays, fractions, sb, rows, tail=0):
    """F, Q, P, T and n of subband sb, from the ring rows (rows(r) gives absolute row r),
    with the on-pulse width on + tail."""
    width = tables.sb_channels
    ch0 = sb * width
    d = np.asarray(delays[ch0:ch0 + width], dtype=np.int64)
    frac = np.asarray(fractions[ch0:ch0 + width], dtype=np.int64)
    on = window.on + tail
    big_n = window.pre + window.post
    mode = m.delay_mode_of(tables)
    extra = 1 if mode == m.DELAY_LINEAR else 0
    first = int(d.min()) - window.pre - window.guard
    last = int(d.max()) + on + extra + window.guard + window.post - 1
    block = np.stack([np.asarray(rows(m.seq_add(cand.seq, off)))[ch0:ch0 + width]
                      for off in range(first, last + 1)]).astype(np.int64)
    columns = np.arange(width)

    def samples(lags):
        index = d[None, :] + np.asarray(list(lags), dtype=np.int64)[:, None] - first
        return block[index, columns[None, :]]

    on_rows = samples(range(on + extra))
    if mode == m.DELAY_LINEAR:
        edge = np.full((on + 1, width), 1 << m.DFRAC, dtype=np.int64)
        edge[0] = (1 << m.DFRAC) - frac
        edge[on] = frac
    else:
        edge = np.full((on, width), 1 << m.DFRAC, dtype=np.int64)
    s_on = (edge * on_rows).sum(axis=0)
    moment = (moment_weights(mode, on, frac) * on_rows).sum(axis=0)
    after = on + extra + window.guard
    off = samples(list(range(-(window.guard + window.pre), -window.guard))
                  + list(range(after, after + window.post)))
    s_1 = off.sum(axis=0)
    s_2 = (off * off).sum(axis=0)
    h = frac * ((1 << m.DFRAC) - frac)

    v = [big_n * int(a) - int(b) * int(b) for a, b in zip(s_2, s_1)]
    x = [big_n * int(a) - (1 << m.DFRAC) * on * int(b) for a, b in zip(s_on, s_1)]
    keep = [k for k in range(width) if not tables.mask[ch0 + k]]
    if keep:
        median = m.median_value([v[k] for k in keep])
        keep = [k for k in keep if 256 * v[k] <= tables.mask_mult * median]
    if not keep:
        return Sums(0, 0, 0, 0, 0)
    groups = tables.build.gain_groups
    gains = [int(tables.gain[beam * groups + (ch0 + k) // m.GAIN_GROUP]) for k in range(width)]
    f = sum(gains[k] * x[k] for k in keep)
    q = sum(gains[k] ** 2 * v[k] for k in keep)
    p = sum(gains[k] ** 2 * v[k] * int(h[k]) for k in keep)
    t = big_n * sum(gains[k] * int(moment[k]) for k in keep)
    return Sums(f, q, p, t, len(keep))


# arrival of one subband

def measured(f, q, flags):
    return f > 0 and q > 0 and not flags & UNMEASURED


def arrival_flag(f, q, t, flags, on, mode, edge):
    """Whether a subband with these exact sums and flags must carry ARRIVAL."""
    if not measured(f, q, flags):
        return False
    if on == 1 or (mode == m.DELAY_LINEAR and on <= 2):
        return True
    return 256 * abs(t) > (256 * on - 2 * edge) * f


class Arrival:
    def __init__(self, tau=0.0, weight=0.0, error=0.0):
        self.tau = tau
        self.weight = weight
        self.error = error


def arrival(f, q, p, t, flags, window, tail=0):
    """float64 tau, w_tau and err_tau from the exact sums; zeros where none is reported."""
    on = window.on + tail
    big_n = window.pre + window.post
    if on < 2 or not measured(f, q, flags):
        return Arrival()
    tau = Fraction(t, 2 * f)
    u = (1 << 15) * on * (big_n + on) * q - big_n * p
    u_t = (1 << 15) * on * q - 3 * p
    a = Fraction(big_n * (on * on - 1) * u_t, 6)
    b = 2 * tau * tau * u
    weight = Fraction((big_n - 1) * f * f) / (a + b)
    return Arrival(float(tau), float(weight), 1.0 / math.sqrt(float(weight)))


def saturate(value, frac, signed=True, bits=32):
    scale = 2.0 ** frac
    if signed:
        return max(-2.0 ** (bits - 1) / scale, min((2.0 ** (bits - 1) - 1) / scale, value))
    return max(0.0, min((2.0 ** bits - 1) / scale, value))


def check_arrival(got, want):
    """Problems of a subband's reported tau and err_tau against the float64 values."""
    problems = []
    tau = got["tau_raw"]
    error = got["err_tau_raw"]
    if want.weight == 0.0:
        if tau or error:
            problems.append("tau %.6f err_tau %.6f, expected 0 and 0" % (got["tau"],
                                                                        got["err_tau"]))
        return problems
    # tau saturates symmetrically, at 2^31 - 1 units either way
    limit = (2.0 ** 31 - 1) / 2.0 ** TAU_FRAC
    ref = max(-limit, min(limit, want.tau))
    if abs(got["tau"] - ref) > TAU_REL * abs(ref) + TAU_ABS:
        problems.append("tau %.6f, float64 %.6f" % (got["tau"], ref))
    ref = saturate(want.error, TAU_FRAC, False)
    if abs(got["err_tau"] - ref) > ERR_TAU_REL * ref + ERR_TAU_ABS:
        problems.append("err_tau %.6f, float64 %.6f" % (got["err_tau"], ref))
    return problems


# DM fit

class DmFit:
    def __init__(self):
        self.count = 0
        self.singular = True
        self.singular_free = False
        self.offset = 0.0
        self.offset_error = 0.0
        self.arrival = 0.0
        self.arrival_error = 0.0
        self.chi2 = 0.0
        self.det = 0.0
        self.max_weight = 0.0


def dm_fit(r, tau, weight, on, det_thresh):
    """float64 weighted fit tau = a + b r with the DM_SINGULAR rule."""
    fit = DmFit()
    fit.count = len(r)
    if fit.count < 2:
        return fit
    r = np.asarray(r, dtype=np.float64)
    tau = np.asarray(tau, dtype=np.float64)
    weight = np.asarray(weight, dtype=np.float64)
    fit.max_weight = float(weight.max())
    keep = weight >= WEIGHT_FLOOR * weight.max()
    r, tau, weight = r[keep], tau[keep], weight[keep]
    if len(r) < 2:
        return fit
    s_w = weight.sum()
    m_r = (weight * r).sum() / s_w
    s_rr = (weight * (r - m_r) ** 2).sum()
    fit.det = s_rr / s_w
    threshold = det_thresh / 2.0 ** 32
    fit.singular_free = abs(fit.det - threshold) <= SINGULAR_MARGIN * max(threshold, 1e-300)
    fit.singular = fit.det < threshold or fit.det <= 0
    if fit.singular and not fit.singular_free:
        return fit
    m_tau = (weight * tau).sum() / s_w
    b = (weight * (r - m_r) * (tau - m_tau)).sum() / s_rr
    a = m_tau - b * m_r
    fit.offset = float(b)
    fit.offset_error = math.sqrt(1.0 / s_rr)
    fit.arrival = on / 2.0 + float(a)
    fit.arrival_error = math.sqrt(1.0 / s_w + m_r * m_r / s_rr)
    fit.chi2 = float((weight * (tau - a - b * r) ** 2).sum())
    return fit


def job_dm_fit(subbands, tables, window, tails=None):
    """The DM fit of a job from (flags, f, q, p, t) of each subband, in subband order.
    Each arrival is fitted from the middle of the window without its tail."""
    refs = ref_delays_of(tables)
    tails = tails or [0] * len(subbands)
    r, tau, weight = [], [], []
    for j, (flags, f, q, p, t) in enumerate(subbands):
        if flags:
            continue
        got = arrival(f, q, p, t, flags, window, tails[j])
        r.append(refs[j] / float(1 << m.CONST_FRAC))
        tau.append(got.tau + tails[j] / 2.0)
        weight.append(got.weight)
    if any(w <= 0 for w in weight):
        # W = 1: every arrival weight is 0, and a fit of zero weights is singular
        fit = DmFit()
        fit.count = len(r)
        return fit
    return dm_fit(r, tau, weight, window.on, tables.det_thresh)


def check_dm(res, fit, mode):
    """Problems of a result's DM fields against the float64 DM fit (None in nearest mode)."""
    problems = []
    raw = (res["dm_offset_raw"], res["dm_error_raw"], res["arrival_raw"], res["arrival_error_raw"],
           res["dm_chi2_raw"])
    if mode != m.DELAY_LINEAR:
        if any(raw) or res["dm_count"] or res["dm_singular"]:
            problems.append("nearest-mode result with DM fields %s, count %d, DM_SINGULAR %d"
                            % (" ".join("%x" % v for v in raw), res["dm_count"],
                               res["dm_singular"]))
        return problems
    if res["dm_count"] != fit.count:
        problems.append("DM subband count %d, expected %d" % (res["dm_count"], fit.count))
    if fit.singular != bool(res["dm_singular"]) and not fit.singular_free:
        problems.append("DM_SINGULAR %d, expected %d (S_rr/S_w %.4g)"
                        % (res["dm_singular"], fit.singular, fit.det))
        return problems
    if res["dm_singular"]:
        if any(raw):
            problems.append("DM_SINGULAR result with DM fields %s" % " ".join("%x" % v
                                                                               for v in raw))
        return problems
    offset_error = saturate(fit.offset_error, TAU_FRAC, False)
    arrival_error = saturate(fit.arrival_error, TAU_FRAC, False)
    checks = [
        ("DM offset", res["dm_offset"], saturate(fit.offset, TAU_FRAC),
         max(DM_OFFSET_SHARE * fit.offset_error, 0.5 * DM_LSB)),
        ("DM offset error", res["dm_error"], offset_error,
         max(DM_ERROR_REL * offset_error, 0.5 * DM_LSB)),
        ("arrival offset", res["arrival"], saturate(fit.arrival, TAU_FRAC),
         max(DM_OFFSET_SHARE * fit.arrival_error, 0.5 * DM_LSB)),
        ("arrival offset error", res["arrival_error"], arrival_error,
         max(DM_ERROR_REL * arrival_error, 0.5 * DM_LSB)),
    ]
    if fit.max_weight < DM_CHI_WEIGHT_LIMIT:
        chi2 = saturate(fit.chi2, m.CHI_FRAC, False, DM_CHI_BITS)
        checks.append(("DM chi-square", res["dm_chi2"], chi2, DM_CHI_ABS + DM_CHI_REL * chi2))
    for name, got, ref, tolerance in checks:
        if abs(got - ref) > tolerance:
            problems.append("%s %.6f, float64 fit %.6f (tolerance %.6f)" % (name, got, ref,
                                                                             tolerance))
    return problems


# records

def unpack_result(words):
    w1, w4, w5, w6 = words[1], words[4], words[5], words[6]
    return {
        "dm_singular": (w1 >> DM_SINGULAR_BIT) & 1,
        "dm_count": (w4 >> DM_COUNT_LSB) & 0xFF,
        "dm_chi2_raw": w4 & ((1 << DM_CHI_BITS) - 1),
        "dm_chi2": (w4 & ((1 << DM_CHI_BITS) - 1)) / 2.0 ** m.CHI_FRAC,
        "dm_offset_raw": w5 >> 32,
        "dm_offset": m.to_signed(w5 >> 32, 32) / 2.0 ** TAU_FRAC,
        "dm_error_raw": w5 & 0xFFFFFFFF,
        "dm_error": (w5 & 0xFFFFFFFF) / 2.0 ** TAU_FRAC,
        "arrival_raw": w6 >> 32,
        "arrival": m.to_signed(w6 >> 32, 32) / 2.0 ** TAU_FRAC,
        "arrival_error_raw": w6 & 0xFFFFFFFF,
        "arrival_error": (w6 & 0xFFFFFFFF) / 2.0 ** TAU_FRAC,
    }


def unpack_subband(words):
    """Every field of one subband of a vector record, from its seven words."""
    w0, w1, w2, w3, w4, w5, w6 = words
    return {
        "f": m.to_signed(w0, 64),
        "q": w1 | (((w2 >> 48) & 0xFFFF) << 64),
        "flags": (w2 >> 40) & 0xFF,
        "n": (w2 >> 16) & 0x7FF,
        "x": m.to_signed(w2 & 0xFFFF, 16),
        "p": w3 | ((w4 & ((1 << 30) - 1)) << 64),
        "t": m.to_signed(w5 | (((w4 >> 48) & 0xFFFF) << 64), T_BITS),
        "tau_raw": w6 >> 32,
        "tau": m.to_signed(w6 >> 32, 32) / 2.0 ** TAU_FRAC,
        "err_tau_raw": w6 & 0xFFFFFFFF,
        "err_tau": (w6 & 0xFFFFFFFF) / 2.0 ** TAU_FRAC,
        "reserved": ((w2 >> 27) & 0x1FFF) | (((w4 >> 30) & 0x3FFFF) << 13),
    }


def vector_subband(vector, j):
    start = 1 + VEC_SB_WORDS * j
    return unpack_subband(vector[start:start + VEC_SB_WORDS])


def vector_words(subbands):
    return 1 + VEC_SB_WORDS * subbands


def subband_count(vector):
    return (len(vector) - 1) // VEC_SB_WORDS


def pack_subband(f, q, p, t, n, x, flags, tau=0.0, error=0.0):
    """Seven vector words; tau and error are rounded to the record's format."""
    mask = (1 << 64) - 1
    t_raw = t & ((1 << T_BITS) - 1)
    tau_raw = m.fixed_signed(tau, TAU_FRAC) & 0xFFFFFFFF
    error_raw = m.fixed_unsigned(error, TAU_FRAC)
    return [f & mask, q & mask,
            ((q >> 64) << 48) | (flags << 40) | (n << 16) | (x & 0xFFFF),
            p & mask, ((t_raw >> 64) << 48) | (p >> 64), t_raw & mask,
            (tau_raw << 32) | error_raw]


def pack_dm(fit, mode):
    """Words 4 (low half), 5 and 6 of a result and its DM_SINGULAR bit."""
    if mode != m.DELAY_LINEAR:
        return 0, 0, 0, 0
    if fit.singular:
        return fit.count << DM_COUNT_LSB, 0, 0, 1
    low = (fit.count << DM_COUNT_LSB) | m.fixed_unsigned(fit.chi2, m.CHI_FRAC, DM_CHI_BITS)
    word5 = ((m.fixed_signed(fit.offset, TAU_FRAC) & 0xFFFFFFFF) << 32) | m.fixed_unsigned(
        fit.offset_error, TAU_FRAC)
    word6 = ((m.fixed_signed(fit.arrival, TAU_FRAC) & 0xFFFFFFFF) << 32) | m.fixed_unsigned(
        fit.arrival_error, TAU_FRAC)
    return low, word5, word6, 0
