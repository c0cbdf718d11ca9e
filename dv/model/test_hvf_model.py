"""Checks of the reference model against hand-worked cases and against
independent NumPy routines."""

import math
import os
import subprocess
import sys
import tempfile

import numpy as np
import scipy.optimize

import hvf_model as m
import hvf_stim
from hvf_stim import Burst

failures = 0


def check(cond, text):
    global failures
    if not cond:
        failures += 1
        print("Error: " + text)


def test_sequence_arithmetic():
    check(m.older(0xFFFFFFFF, 0), "wrap: 0xFFFFFFFF is older than 0")
    check(not m.older(0, 0xFFFFFFFF), "wrap: 0 is newer than 0xFFFFFFFF")
    check(m.seq_diff(5, 0xFFFFFFFE) == 7, "difference across the wrap")


def test_delays():
    check(m.largest_delay(3, 1 << 20) == 3, "unit constant")
    check(m.largest_delay(1, 3 << 19) == 2, "1.5 rounds up")
    check(m.largest_delay(1, (3 << 19) - 1) == 1, "just below 1.5 rounds down")


def test_histogram():
    # V = 4096: e = 12, h = 0, bin 12; V = 6144: h = 1, bin 13
    check(m.histogram_bin(4096) == 12, "bin of 4096")
    check(m.histogram_bin(6144) == 13, "bin of 6144")
    check(m.histogram_bin(1) == 0 and m.histogram_bin(0) == 0, "bins at the bottom")
    check(m.histogram_bin(1 << 60) == 63, "top bin saturates")
    # median bin 12 gives b = 24, M = 2 * 2^11
    check(m.median_value([4096, 4096, 1 << 40]) == 4096, "median of three")
    # bin 13 gives b = 25, M = 3 * 2^11
    check(m.median_value([6144, 6144, 6200, 1]) == 6144, "odd bin value")


def test_fit_power_law():
    rng = np.random.default_rng(3)
    x = np.linspace(-0.17, 0.15, 16)
    w = rng.uniform(50, 400, 16)
    y = 2.0 - 3.5 * x + rng.normal(0, 1, 16) / np.sqrt(w)
    res = m.wls_fit(x, y, w, 0, 1)
    coef, cov = np.polyfit(x, y, 1, w=np.sqrt(w), cov="unscaled")
    check(abs(res.index - coef[0]) < 1e-9, "power-law index against polyfit")
    check(abs(res.amplitude - coef[1]) < 1e-9, "amplitude against polyfit")
    check(abs(res.error - math.sqrt(cov[0, 0])) < 1e-9, "index error against polyfit")
    chi2 = float((w * (y - np.polyval(coef, x)) ** 2).sum())
    check(abs(res.chi2 - chi2) < 1e-9 * max(1.0, chi2), "chi-square against polyfit")


def test_fit_running():
    rng = np.random.default_rng(4)
    x = np.linspace(-0.17, 0.15, 16)
    w = rng.uniform(50, 400, 16)
    y = 1.0 + 2.0 * x - 9.0 * x * x + rng.normal(0, 1, 16) / np.sqrt(w)
    res = m.wls_fit(x, y, w, 1, 1)

    def model(xx, a, b, c):
        return a + b * xx + c * xx * xx

    popt, pcov = scipy.optimize.curve_fit(model, x, y, sigma=1 / np.sqrt(w), absolute_sigma=True)
    check(abs(res.index - popt[1]) < 1e-7, "running index against curve_fit")
    check(abs(res.curvature - popt[2]) < 1e-6, "curvature against curve_fit")
    check(abs(res.error - math.sqrt(pcov[1, 1])) < 1e-7, "running index error against curve_fit")


def test_singular():
    check(m.wls_fit([0.1], [1.0], [1.0], 0, 0).singular, "one subband is singular")
    check(m.wls_fit([0.1, 0.2], [1.0, 2.0], [1.0, 1.0], 1, 0).singular,
          "two subbands are singular in running mode")
    x = [0.0, 0.01]
    det = m.normalized_determinant(np.array(x), np.array([1.0, 1.0]), 0)
    check(abs(det - 2.5e-5) < 1e-12, "normalized determinant of two points")
    check(m.wls_fit(x, [1.0, 2.0], [1.0, 1.0], 0, int(3e-5 * 2 ** 32)).singular,
          "determinant below the threshold")
    check(not m.wls_fit(x, [1.0, 2.0], [1.0, 1.0], 0, int(2e-5 * 2 ** 32)).singular,
          "determinant above the threshold")


def test_weight_floor():
    x = [-0.1, 0.0, 0.1, 0.2]
    y = [1.0, 1.1, 1.2, 5.0]
    w = [1.0, 1.0, 1.0, 1e-12]
    res = m.wls_fit(x, y, w, 0, 1)
    check(res.count == 4, "a negligible subband is still counted")
    check(abs(res.index - 1.0) < 1e-9, "a negligible subband adds nothing to the fit")


def test_admission_order():
    build = m.Build("hvf")
    bank = m.Bank(build)
    bank.window[0] = m.Window(4, 16, 16, 2)
    bank.c_max = 1 << 20
    ring = m.RingState()
    ring.beams[0].start(1000)
    ring.beams[0].expected = ring.beams[0].issued = ring.beams[0].committed = 1100
    cand = m.Candidate(1050, 0, 0, 0, 100, 1)
    check(m.admission(cand, False, bank, build, 128, 16, ring)[0] == m.DROP_DISABLED, "disabled")
    check(m.admission(cand, True, bank, build, 128, 16, ring)[0] == m.DROP_NONE, "admitted")
    bad = m.Candidate(1050, 200, 0, 0, 100, 2)
    check(m.admission(bad, True, bank, build, 128, 16, ring)[0] == m.DROP_BAD_DM, "bad DM")
    # BAD_DM is checked before TOO_LONG, and TOO_LONG before EXPIRED
    long_one = m.Candidate(1005, 80, 0, 0, 100, 3)
    check(m.admission(long_one, True, bank, build, 128, 16, ring)[0] == m.DROP_TOO_LONG,
          "too long before expired")
    early = m.Candidate(1010, 0, 0, 0, 100, 4)
    check(m.admission(early, True, bank, build, 128, 16, ring)[0] == m.DROP_GENERATION,
          "before gen_start")
    old = m.Candidate(1025, 0, 0, 0, 100, 5)
    check(m.admission(old, True, bank, build, 128, 16, ring)[0] == m.DROP_EXPIRED, "expired")
    ahead = m.Candidate(1300, 0, 0, 0, 100, 6)
    check(m.admission(ahead, True, bank, build, 128, 16, ring)[0] == m.DROP_FUTURE, "future")


def test_integration():
    build = m.Build("hvf")
    bank = m.Bank(build)
    bank.channels, bank.subbands, bank.sb_channels = 128, 4, 32
    bank.mask_mult = 1 << 16
    bank.gain[:] = 1
    window = m.Window(2, 2, 2, 0)
    rows = {}
    for r in range(990, 1010):
        rows[r] = np.full(4096, 10, dtype=np.uint8)
    rows[1000][:32] = 20
    rows[1001][:32] = 30
    cand = m.Candidate(1000, 0, 4, 0, 1, 1)
    delays = np.zeros(128, dtype=np.int64)
    res = m.integrate_subband(bank, 0, cand, window, delays, 0, lambda r: rows[r])
    # per channel: S_on = 256 * 50, S_1 = 40, S_2 = 400; X = 4 * 256 * 50 - 256 * 2 * 40; V = 0
    check(res.f == 256 * 32 * 120 and res.q == 0 and res.n == 32, "flat subband sums")
    check(res.neg and not res.flags, "Q = 0 marks NEG, set once the other flags are known")


def test_linear_delays():
    build = m.Build("hvf")
    bank = m.Bank(build)
    bank.channels, bank.subbands, bank.sb_channels = 128, 4, 32
    bank.delay_mode = m.DELAY_LINEAR
    # c = 5 rows plus f/256 at DM code 1, and 6 + 7.5 / 256 rows at DM code 2 rounded up
    for f in (0, 1, 128, 255):
        bank.delay[0] = (5 << 20) + (f << 12)
        bank.c_max = bank.delay[0]
        d, clipped = m.channel_delays(bank, 1, m.largest_delay(1, bank.c_max, m.DELAY_LINEAR))
        frac = m.channel_fractions(bank, 1)
        check(d[0] == 5 and frac[0] == f and not clipped[0], "i = 5, f = %d" % f)
    bank.delay[0] = (3 << 20) + (15 << 10)
    bank.c_max = bank.delay[0]
    check(m.channel_fractions(bank, 2)[0] == 8 and m.channel_delays(bank, 2, 0)[0][0] == 6,
          "d8 of 6 + 7.5/256 rows rounds to f = 8")
    # TABLE: a constant above C_MAX clips d8 to D8 = 1.25 rows at DM code 1
    bank.delay[0] = (1 << 20) + (1 << 19)
    bank.delay[1] = (1 << 20) + (1 << 18)
    bank.c_max = bank.delay[1]
    d, clipped = m.channel_delays(bank, 1, 1)
    frac = m.channel_fractions(bank, 1)
    check(d[0] == 1 and frac[0] == 64 and clipped[0] and not clipped[1], "TABLE clip to D8")
    bank.delay_mode = m.DELAY_NEAREST
    d, clipped = m.channel_delays(bank, 1, m.largest_delay(1, bank.c_max))
    check(d[0] == 1 and clipped[0] and m.channel_fractions(bank, 1)[0] == 0,
          "nearest mode rounds 1.5 to 2, clips to D = 1 and has f = 0")
    # D of the two modes: C_MAX = 2.75 rows gives 3 by rounding, 704 / 256 and 2 in linear mode
    c_max = (11 << 20) // 4
    check(m.largest_delay(1, c_max) == 3 and m.largest_delay8(1, c_max) == 704
          and m.largest_delay(1, c_max, m.DELAY_LINEAR) == 2, "D in both modes")
    check(m.largest_delay(0, c_max, m.DELAY_LINEAR) == 0, "DM 0")
    check(m.largest_delay(65535, (1 << 24) - 1, m.DELAY_LINEAR)
          == (65535 * ((1 << 24) - 1) + 2048) >> 20, "largest DM code and constant")


def test_linear_row_range():
    build = m.Build("hvf")
    bank = m.Bank(build)
    bank.channels, bank.subbands, bank.sb_channels = 128, 4, 32
    bank.window[0] = m.Window(4, 16, 16, 2)
    bank.c_max = (11 << 20) // 4
    cand = m.Candidate(1050, 1, 0, 0, 100, 1)
    # nearest: 1050 + 3 + 4 + 2 + 16 - 1; linear: 1050 + 2 + 4 + 1 + 2 + 16 - 1
    check(m.row_range(cand, bank.window[0], bank.c_max) == (1032, 1074, 3), "nearest row range")
    check(m.row_range(cand, bank.window[0], bank.c_max, m.DELAY_LINEAR) == (1032, 1074, 2),
          "linear row range: one row less of D, one extra row")
    bank.c_max = 1 << 20
    check(m.row_range(cand, bank.window[0], bank.c_max, m.DELAY_LINEAR)[1] == 1073
          and m.row_range(cand, bank.window[0], bank.c_max)[1] == 1072, "extra row at D = 1")
    # TOO_LONG: 1 + 4 + 16 + 16 + 4 = 41 rows fit 57 - 16; the extra row makes 42
    ring = m.RingState()
    ring.beams[0].start(1000)
    ring.beams[0].expected = ring.beams[0].issued = ring.beams[0].committed = 1100
    check(m.admission(cand, True, bank, build, 57, 16, ring)[0] == m.DROP_NONE,
          "41 rows admitted in nearest mode")
    bank.delay_mode = m.DELAY_LINEAR
    check(m.admission(cand, True, bank, build, 57, 16, ring)[0] == m.DROP_TOO_LONG,
          "42 rows too long in linear mode")
    # FUTURE is decided on the last row with the extra row
    ring.beams[0].committed = 1073 - 57
    check(m.admission(cand, True, bank, build, 57, 0, ring)[0] == m.DROP_FUTURE, "future")
    ring.beams[0].committed += 1
    check(m.admission(cand, True, bank, build, 57, 0, ring)[0] != m.DROP_FUTURE, "not future")
    check(m.subband_spans(bank, cand, bank.window[0], np.zeros(128, dtype=np.int64)
                          )[0] == (-18, 22), "span with the extra row")


def hand_bank(mode, f):
    build = m.Build("hvf")
    bank = m.Bank(build)
    bank.channels, bank.subbands, bank.sb_channels = 128, 4, 32
    bank.mask_mult = 1 << 16
    bank.gain[:] = 1
    bank.delay_mode = mode
    bank.delay[:128] = f << 12
    bank.c_max = 1 << 20
    return bank


def test_linear_integration():
    # pre rows 10, 12 at p = -2, -1; then 20, 30, 40, 14, 16 from p = 0
    window = m.Window(2, 2, 2, 0)
    values = {-2: 10, -1: 12, 0: 20, 1: 30, 2: 40, 3: 14, 4: 16}
    rows = {}
    for p in range(-4, 8):
        rows[1000 + p] = np.full(4096, values.get(p, 0), dtype=np.uint8)
    cand = m.Candidate(1000, 1, 0, 0, 1, 1)
    zero = np.zeros(128, dtype=np.int64)
    # linear: S_1 = 10 + 12 + 14 + 16 = 52, S_2 = 696, V = 4 * 696 - 52^2 = 80
    for f in (0, 1, 64, 128, 255):
        bank = hand_bank(m.DELAY_LINEAR, f)
        res = m.integrate_subband(bank, 0, cand, window, zero, 1, lambda r: rows[r])
        s_on = (256 - f) * 20 + 256 * 30 + f * 40
        x = 4 * s_on - 256 * 2 * 52
        h = f * (256 - f)
        check(res.f == 32 * x and res.q == 32 * 80 and res.p == 32 * 80 * h,
              "linear sums at f = %d: F %d Q %d P %d" % (f, res.f, res.q, res.p))
    bank = hand_bank(m.DELAY_LINEAR, 64)
    res = m.integrate_subband(bank, 0, cand, window, zero, 0, lambda r: rows[r])
    check(res.f == 32 * 29696 and res.p == 32 * 80 * 12288, "f = 64 worked through")
    # nearest: post rows are 40 and 14, S_1 = 76, S_2 = 2040, V = 2384, X = 4 * 12800 - 512 * 76
    bank = hand_bank(m.DELAY_NEAREST, 64)
    res = m.integrate_subband(bank, 0, cand, window, zero, 0, lambda r: rows[r])
    check(res.f == 32 * 12288 and res.q == 32 * 2384 and res.p == 0, "nearest sums")
    check(res.f // 256 == 32 * (4 * 50 - 2 * 76), "nearest F is 256 times the first release's")


def test_on_one():
    window = m.Window(1, 1, 1, 0)
    rows = {1000 + p: np.full(4096, v, dtype=np.uint8)
            for p, v in ((-2, 0), (-1, 10), (0, 100), (1, 200), (2, 30), (3, 0))}
    cand = m.Candidate(1000, 1, 0, 0, 1, 1)
    zero = np.zeros(128, dtype=np.int64)
    for f, s_on in ((0, 256 * 100), (1, 255 * 100 + 200), (128, 128 * 300), (255, 100 + 255 * 200)):
        bank = hand_bank(m.DELAY_LINEAR, f)
        res = m.integrate_subband(bank, 0, cand, window, zero, 2, lambda r: rows[r])
        # S_1 = 40, S_2 = 1000, V = 2 * 1000 - 1600; X = 2 S_on - 256 * 40
        check(res.f == 32 * (2 * s_on - 256 * 40) and res.q == 32 * 400,
              "on = 1, f = %d: two edge weights only" % f)
    bank = hand_bank(m.DELAY_NEAREST, 0)
    res = m.integrate_subband(bank, 0, cand, window, zero, 2, lambda r: rows[r])
    # nearest: on row 100, flanks 10 and 200
    check(res.f == 32 * (2 * 256 * 100 - 256 * 210), "on = 1 in nearest mode")


def test_variance_and_log():
    window = m.Window(2, 2, 2, 0)
    sb = m.SubbandResult()
    sb.f, sb.q, sb.p, sb.n = 32 * 29696, 32 * 80, 32 * 80 * 12288, 32
    u = m.variance_term(sb.q, sb.p, window)
    # 2^15 * 2 * 6 * 2560 - 4 * 2560 * 12288
    check(u == 1006632960 - 125829120, "U worked through")
    y, w = m.log_domain(sb, window)
    check(abs(y - (math.log2(32 * 29696) - 8 - 2 - 5)) < 1e-12, "y with the -8")
    check(abs(w - (32 * 29696 * math.log(2)) ** 2 * 3 / (2 * u)) < 1e-9 * w, "weight from U")
    # nearest: P = 0 and the weight is the first release's for F / 256
    sb.p = 0
    _, w = m.log_domain(sb, window)
    old = (32 * 29696 / 256 * math.log(2)) ** 2 / (2 * 6 / 3 * sb.q)
    check(abs(w - old) < 1e-12 * old, "nearest weight unchanged")
    check(m.variance_term(1, 1 << 14, m.Window(1, 1, 1, 0)) > 0, "U positive at the largest h")


def box_rows(f, width, amplitude, baseline):
    """Rows of a box at arrival 5 + f / 256 rows, as the spectrometer model writes them."""
    burst = Burst(0, 1000, 1, 0, np.full(4096, float(amplitude)), None, width, placement="box",
                  arrivals=np.full(4096, 5.0 + f / 256.0))
    return lambda r: np.round(baseline + burst.signal(r - 1000)).astype(np.uint8)


def test_box_formula():
    window = m.Window(3, 4, 4, 1)
    zero = np.zeros(128, dtype=np.int64)
    cand = m.Candidate(1000, 1, 0, 0, 1, 1)
    # A = 128: every overlap of the box with a row is a whole sample when f is even
    for f in (0, 1, 64, 128, 200, 255):
        phi = f / 256.0
        for mode in (m.DELAY_LINEAR, m.DELAY_NEAREST):
            bank = hand_bank(mode, 0)
            bank.delay[:128] = (5 << 20) + (f << 12)
            bank.c_max = int(bank.delay[0])
            delays, _ = m.channel_delays(bank, 1, m.largest_delay(1, bank.c_max, mode))
            res = m.integrate_subband(bank, 0, cand, window, delays, 0, box_rows(f, 3, 128, 40))
            if mode == m.DELAY_LINEAR:
                rows = 3 - f * (256 - f) / 2.0 ** 15
            else:
                rows = 3 - min(phi, 1 - phi)
            got = res.f / (256.0 * 8 * 32 * 128)
            tol = 0.0 if f % 2 == 0 else 2 * 0.5 / 128
            check(abs(got - rows) <= tol, "box at f = %d, mode %d: %.6f rows, formula %.6f"
                  % (f, mode, got, rows))


def test_records():
    w1 = m.record_word1(7, 3, 0, 0x21, 12, 900, m.DELAY_LINEAR)
    check(w1 >> 22 & 1 == 1 and m.unpack_word1(w1)["delay_mode"] == 1
          and m.unpack_word1(w1)["reserved"] == 0 and m.unpack_word1(w1)["count"] == 12,
          "result word 1 bit 22")
    w1 = m.record_word1(7, 3, 0, 0x80, 12, 900, m.DELAY_LINEAR, dm_singular=True)
    check(w1 >> 21 & 1 == 1 and m.unpack_word1(w1)["dm_singular"] == 1
          and m.unpack_word1(w1)["reserved"] == 0 and m.unpack_word1(w1)["flags"] == 0x80,
          "DM_SINGULAR in word 1 bit 21")
    check(m.vector_words(16) == 113, "vector of 16 subbands is 113 words")
    p = (0x2ABCDEF << 64) | 0x123456789ABCDEF0
    t = -(0x1234 << 64) - 0x0FEDCBA987654321
    words = [(-5) & ((1 << 64) - 1), 7, (3 << 48) | (0x10 << 40) | (32 << 16) | 0xFFFE,
             p & ((1 << 64) - 1), ((t >> 64) & 0xFFFF) << 48 | (p >> 64),
             t & ((1 << 64) - 1), (((-3 << 15) & 0xFFFFFFFF) << 32) | (5 << 14)]
    got = m.unpack_vector_subband(words)
    check(got["f"] == -5 and got["q"] == 7 + (3 << 64) and got["p"] == p and got["n"] == 32
          and got["x"] == -2 and got["flags"] == 0x10 and got["reserved"] == 0 and got["t"] == t
          and got["tau"] == -1.5 and got["err_tau"] == 1.25, "seven-word vector subband")
    check(m.unpack_vector_subband(words[:4] + [words[4] | (1 << 30)] + words[5:])["reserved"] != 0,
          "P bits above 93")
    check(m.unpack_vector_subband(words[:4] + [words[4] | (1 << 47)] + words[5:])["reserved"] != 0,
          "bits between T and P")
    sb = m.SubbandResult()
    sb.f, sb.q, sb.p, sb.t, sb.n, sb.x, sb.flags = -5, 7 + (3 << 64), p, t, 32, -2, 0x10
    check(m.pack_vector_subband(sb, -1.5, 1.25) == words, "vector subband packed")
    fit = m.FitResult()
    fit.index, fit.error, fit.curvature, fit.amplitude, fit.chi2 = -2.5, 0.125, 0.0, 3.0, 7.5
    dm = m.DmFitResult()
    dm.count, dm.offset, dm.error, dm.arrival, dm.arrival_error, dm.chi2 = 12, -0.25, 0.5, 4.0, 1.0, 9.0
    res = m.unpack_result([0, 0] + m.pack_result(fit, dm))
    check((res["index"], res["error"], res["amplitude"], res["chi2"]) == (-2.5, 0.125, 3.0, 7.5)
          and (res["dm_count"], res["dm_offset"], res["dm_error"], res["arrival"],
               res["arrival_error"], res["dm_chi2"]) == (12, -0.25, 0.5, 4.0, 1.0, 9.0),
          "result words 2 to 6 packed and unpacked")
    dm.chi2 = 1e9
    check(m.unpack_result([0, 0] + m.pack_result(fit, dm))["dm_chi2_raw"] == (1 << 24) - 1,
          "DM chi-square saturates at 24 bits")
    dm.singular = True
    words = m.pack_result(fit, dm)
    check(words[3] == 0 and words[4] == 0 and (words[2] >> 24) & 0xFF == 12
          and words[2] & 0xFFFFFF == 0, "DM_SINGULAR keeps only the DM count")


def test_table_registers():
    bank = m.Bank(m.Build("hvf"))
    check(bank.decode(0xF100) == ("edge", 0) and bank.decode(0xF13C) == ("edge", 15)
          and bank.decode(0xF140) is None, "EDGE of 16 window entries")
    check(bank.decode(0xF200) == ("ref_delay", 0) and bank.decode(0xF23C) == ("ref_delay", 15)
          and bank.decode(0xF240) is None, "REF_DELAY up to the build's subbands")
    check(m.Bank(m.Build("hvf_narrow")).decode(0xF27C) == ("ref_delay", 31),
          "REF_DELAY of the narrow build")
    bank.write("edge", 3, 0xFFFF1234)
    bank.write("ref_delay", 2, 0xFFABCDEF)
    check(bank.read("edge", 3) == 0x1234 and bank.read("ref_delay", 2) == 0xABCDEF,
          "EDGE holds 16 bits and REF_DELAY 24")


def pulse_rows(pulse, on, pre=4, post=4, guard=1, baseline=40, amplitude=100):
    """Rows around s = 1000 with a flat pulse on the lags in pulse, and off
    rows alternating about the baseline so that Q is not zero."""
    rows = {}
    for p in range(-pre - guard - 2, on + guard + post + 4):
        value = baseline + (2 if p % 2 else -2)
        if 0 <= p < on + 1:
            value = baseline
        if p in pulse:
            value += amplitude
        rows[1000 + p] = np.full(4096, value, dtype=np.uint8)
    return lambda r: rows[r]


def test_moment_weights():
    for on in (1, 2, 3, 8):
        for f in (0, 1, 77, 255):
            t = m.moment_weights(m.DELAY_LINEAR, on, [f])[:, 0]
            a = m.on_weights(m.DELAY_LINEAR, on, [f])[:, 0]
            check(t.sum() == 0 and (a * t).sum() == 0 and abs(t).max() <= 256 * (on - 1),
                  "moment weights of on %d, f %d sum to zero" % (on, f))
            # the same moment over the interpolated samples y(q)
            x = np.arange(3, 3 + on + 1, dtype=np.int64) ** 2
            y = [(256 - f) * x[q] + f * x[q + 1] for q in range(on)]
            check(int((t * x).sum()) == sum((2 * q - on + 1) * y[q] for q in range(on)),
                  "moment over y(q), on %d, f %d" % (on, f))
    t = m.moment_weights(m.DELAY_NEAREST, 4, [0, 0])
    check(t.shape == (4, 2) and list(t[:, 0]) == [-768, -256, 256, 768], "nearest weights")


def test_arrival_box():
    # nearest, on 5: the pulse fills lags 1 and 2, centred a half row before the middle
    window = m.Window(5, 4, 4, 1)
    zero = np.zeros(128, dtype=np.int64)
    cand = m.Candidate(1000, 1, 0, 0, 1, 1)
    bank = hand_bank(m.DELAY_NEAREST, 0)
    sb = m.integrate_subband(bank, 0, cand, window, zero, 0, pulse_rows({1, 2}, 5))
    # X = 256 (8 * 400 - 5 * 320) per channel, M = 256 * (-4 * 40 - 2 * 140 + 2 * 40 + 4 * 40)
    check(sb.f == 32 * 256 * 1600 and sb.t == 8 * 32 * 256 * -200, "F and T of a box")
    tau, weight, err = m.arrival(sb, window)
    check(tau == -0.5, "tau of a noise-free box is its centroid offset: %g" % tau)
    u = m.variance_term(sb.q, 0, window)
    u_t = (1 << 15) * 5 * sb.q
    want = 7 * sb.f ** 2 / (8 * 24 * u_t / 6 + 2 * 0.25 * u)
    check(abs(weight - want) < 1e-12 * want and abs(err - want ** -0.5) < 1e-12 * err,
          "arrival weight and error worked through")
    edge = 384  # a boxcar of 3 rows
    sb.settle_arrival(5, edge, m.DELAY_NEAREST)
    check(not sb.flags, "a box clear of the edges has no ARRIVAL")
    # the pulse at lags 3 to 5 loses lag 5 to the guard row, tau = 1.5
    cut = m.integrate_subband(bank, 0, cand, window, zero, 0, pulse_rows({3, 4, 5}, 5))
    check(m.arrival(cut, window)[0] == 1.5, "tau of the cut pulse")
    cut.settle_arrival(5, edge, m.DELAY_NEAREST)
    check(cut.flags == m.FLAG_ARRIVAL, "a pulse cut by the window edge gets ARRIVAL")
    # exactly at the bound: 256 |T| = (256 W - 2 E) F is not above it
    check(not m.arrival_rule(cut.f, cut.q, cut.t, 5, 256, m.DELAY_NEAREST)
          and m.arrival_rule(cut.f, cut.q, cut.t, 5, 257, m.DELAY_NEAREST),
          "the ARRIVAL compare is strict")
    # linear, f = 0 gives the nearest sums with an empty extra row
    bank = hand_bank(m.DELAY_LINEAR, 0)
    sb = m.integrate_subband(bank, 0, cand, window, zero, 0, pulse_rows({1, 2}, 5))
    check(m.arrival(sb, window)[0] == -0.5, "linear tau at f = 0")
    # a flag that leaves the subband unmeasured keeps ARRIVAL away, a free one leaves it open
    cut = m.integrate_subband(hand_bank(m.DELAY_NEAREST, 0), 0, cand, window, zero, 0,
                              pulse_rows({3, 4, 5}, 5))
    cut.flags = m.FLAG_TABLE
    cut.settle_arrival(5, edge, m.DELAY_NEAREST)
    check(cut.flags == m.FLAG_TABLE and m.arrival(cut, window) == (0.0, 0.0, 0.0),
          "TABLE subband is not measured")
    cut.flags, cut.free_flags = 0, m.FLAG_RACE
    cut.settle_arrival(5, edge, m.DELAY_NEAREST)
    check(cut.flags == 0 and cut.free_flags == m.FLAG_RACE | m.FLAG_ARRIVAL, "ARRIVAL left open")


def test_arrival_narrow_windows():
    zero = np.zeros(128, dtype=np.int64)
    cand = m.Candidate(1000, 1, 0, 0, 1, 1)
    for mode in (m.DELAY_NEAREST, m.DELAY_LINEAR):
        window = m.Window(1, 4, 4, 1)
        sb = m.integrate_subband(hand_bank(mode, 64), 0, cand, window, zero, 0, pulse_rows({0}, 1))
        check(sb.t == 0 and sb.f > 0, "on = 1 has no moment, mode %d" % mode)
        sb.settle_arrival(1, 0, mode)
        check(sb.flags == m.FLAG_ARRIVAL and m.arrival(sb, window) == (0.0, 0.0, 0.0),
              "W = 1 is always ARRIVAL with zero arrival fields, mode %d" % mode)
    window = m.Window(2, 4, 4, 1)
    for mode, flagged in ((m.DELAY_NEAREST, 0), (m.DELAY_LINEAR, m.FLAG_ARRIVAL)):
        sb = m.integrate_subband(hand_bank(mode, 0), 0, cand, window, zero, 0,
                                 pulse_rows({0, 1}, 2))
        check(sb.t == 0, "a centred pulse has T = 0")
        sb.settle_arrival(2, 0, mode)
        check(sb.flags == flagged, "W = 2 flags ARRIVAL in linear mode only")
    sb = m.SubbandResult()
    sb.f, sb.q, sb.t = 0, 10, 5
    check(not m.arrival_rule(sb.f, sb.q, sb.t, 1, 0, m.DELAY_NEAREST), "F = 0 is never ARRIVAL")


def test_dm_fit_by_hand():
    res = m.dm_fit([1.0, 3.0], [0.5, 1.5], [4.0, 4.0], 6, 1)
    check(not res.singular and res.count == 2, "two subbands fit")
    check(res.offset == 0.5 and res.arrival == 3.0 and res.chi2 == 0.0,
          "offset 0.5 and arrival W / 2 + 0: %g %g" % (res.offset, res.arrival))
    check(abs(res.error - math.sqrt(1 / 8)) < 1e-15
          and abs(res.arrival_error - math.sqrt(1 / 8 + 4 / 8)) < 1e-15, "errors by hand")
    # three points, unequal weights: chi-square against a direct solve
    r = np.array([0.2, 1.1, 1.9])
    tau = np.array([0.1, -0.2, 0.4])
    w = np.array([3.0, 1.0, 2.0])
    res = m.dm_fit(r, tau, w, 4, 1)
    coef, cov = np.polyfit(r, tau, 1, w=np.sqrt(w), cov="unscaled")
    check(abs(res.offset - coef[0]) < 1e-12 and abs(res.arrival - 2 - coef[1]) < 1e-12,
          "DM fit against polyfit")
    check(abs(res.error - math.sqrt(cov[0, 0])) < 1e-12
          and abs(res.arrival_error - math.sqrt(cov[1, 1])) < 1e-12, "DM errors against polyfit")
    chi2 = float((w * (tau - np.polyval(coef, r)) ** 2).sum())
    check(abs(res.chi2 - chi2) < 1e-12, "DM chi-square against polyfit")


def test_dm_singular():
    check(m.dm_fit([1.0], [0.5], [4.0], 6, 0).singular, "one subband is DM_SINGULAR")
    check(m.dm_fit([], [], [], 6, 0).count == 0, "no subband")
    # S_rr / S_w = 8 / 8 = 1
    at = m.dm_fit([1.0, 3.0], [0.5, 1.5], [4.0, 4.0], 6, 1 << 32)
    check(not at.singular and at.singular_free, "at the threshold: not below it, either verdict")
    below = m.dm_fit([1.0, 3.0], [0.5, 1.5], [4.0, 4.0], 6, (1 << 32) + (1 << 24))
    check(below.singular and not below.singular_free and below.offset == 0.0
          and below.count == 2, "just below the threshold is DM_SINGULAR, count kept")
    check(m.dm_fit([2.0, 2.0], [0.5, 1.5], [4.0, 4.0], 6, 0).singular,
          "equal delay constants: determinant 0")
    # a subband with no flag at all enters the fit, ARRIVAL keeps one out
    window = m.Window(5, 4, 4, 1)
    zero = np.zeros(128, dtype=np.int64)
    cand = m.Candidate(1000, 1, 0, 0, 1, 1)
    bank = hand_bank(m.DELAY_NEAREST, 0)
    a = m.integrate_subband(bank, 0, cand, window, zero, 0, pulse_rows({1, 2}, 5))
    b = m.integrate_subband(bank, 0, cand, window, zero, 1, pulse_rows({2, 3}, 5))
    c = m.integrate_subband(bank, 0, cand, window, zero, 2, pulse_rows({3, 4, 5}, 5))
    c.flags = m.FLAG_ARRIVAL
    refs = [1 << 20, 3 << 20, 5 << 20]
    near = m.dm_fit_subbands([a, b, c], window, refs, m.DELAY_NEAREST, 1)
    check(near.count == 0 and not near.singular and near.offset == 0.0,
          "nearest mode has no DM fit")
    lin = m.dm_fit_subbands([a, b, c], window, refs, m.DELAY_LINEAR, 1)
    check(lin.count == 2 and abs(lin.offset - 0.5) < 1e-12 and abs(lin.arrival - 1.5) < 1e-12,
          "DM fit of two subbands, the ARRIVAL one left out: %g %g" % (lin.offset, lin.arrival))
    check(m.fit_subbands([a, b, c], window, 0, 1).count == 3,
          "the spectral fit keeps the ARRIVAL subband")


def test_offset_bursts():
    build = m.Build("hvf")
    for mode in (m.DELAY_NEAREST, m.DELAY_LINEAR):
        tables = hvf_stim.Tables(build, 16, 256, seed=5, dm_unit=0.25, delay_mode=mode)
        tables.set_window(8, 8, 4, 4, 1, width=2)
        window = tables.windows[8]
        limit = hvf_stim.offset_limit(tables, window, 2, clearance=1.0)
        largest = int(tables.delay.max()) / 2.0 ** 20
        rounding = 0.5 if mode == m.DELAY_NEAREST else 2.0 ** -9
        check(abs(limit * largest - (3.0 - 1.0 - rounding)) < 1e-12, "offset limit, mode %d" % mode)
        for dm in (0, 3):
            for offset in (-limit, 0.0, limit):
                burst = hvf_stim.offset_burst(tables, 0, 1000, dm, 8, np.ones(4096), 2, offset)
                truth = burst.truth(tables)
                if mode == m.DELAY_LINEAR:
                    shift = m.CONST_FRAC - m.DFRAC
                    starts = ((dm * tables.delay + (1 << (shift - 1))) >> shift) / 256.0
                else:
                    starts = tables.delays(dm)[0].astype(float)
                begin = burst.arrivals - starts
                check(begin.min() >= 1.0 - 1e-9 and (begin + 2).max() <= 7.0 + 1e-9,
                      "pulse a row clear of the window, mode %d, DM %d, offset %.3f"
                      % (mode, dm, offset))
                # an equal amplitude in every channel: tau is the mean offset of the subband
                want = (begin + 1.0 - 4.0).reshape(16, 256).mean(axis=1)
                check(np.allclose(truth["tau"], want, atol=1e-12) and truth["offset"] == offset
                      and truth["arrival"] == 4.0, "true arrivals, mode %d" % mode)
    tables = hvf_stim.Tables(build, 16, 256, delay_mode=m.DELAY_LINEAR)
    tables.set_window(8, 8, 4, 4, 1, width=2)
    tables.set_window(9, 6, 4, 4, 1, edge=100)
    check(tables.edge(8) == 512 and tables.edge(9) == 100 and tables.edge(0) == 256,
          "EDGE: half the boxcar plus a row in linear mode, or as set")
    refs = tables.ref_delays()
    check(refs[3] == int(np.floor(tables.delay[768:1024].mean() + 0.5)), "REF_DELAY is the mean")
    writes = dict(tables.apb_writes(1))
    check(writes[m.BANK_BASE[1] + m.TBL_EDGE + 32] == 512
          and writes[m.BANK_BASE[1] + m.TBL_REF_DELAY + 12] == refs[3]
          and m.BANK_BASE[1] + m.TBL_REF_DELAY + 64 not in writes, "EDGE and REF_DELAY loaded")


def test_matcher_catches_faults():
    """The record matcher passes an ideal block and fails each planted fault."""
    top = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top")
    sys.path.insert(0, top)
    import hvf_ideal
    from hvf_session import Session
    from scenarios import SCENARIOS

    params = {"count": 8, "phase_counts": [2, 2, 2, 2], "beams": 4, "dm_pull_range": [0.0, 1e9]}
    with tempfile.TemporaryDirectory() as outdir:
        session = Session(outdir, "hvf", 7)
        SCENARIOS["accuracy-survey"](session, params)
        session.finish()
        for fault in (None,) + hvf_ideal.FAULTS:
            hvf_ideal.write_outputs(outdir, fault)
            run = subprocess.run([sys.executable, os.path.join(top, "compare.py"), outdir],
                                 capture_output=True, text=True)
            passed = run.returncode == 0 and "TEST PASSED" in run.stdout
            if fault is None:
                check(passed, "the ideal block fails the matcher: %s" % run.stdout[-400:])
            else:
                check(not passed, "the matcher misses the planted fault %s" % fault)


def ingest_block(depth=256):
    from hvf_block import Block
    block = Block(m.Build("hvf"))
    block.layout = m.Layout(0, depth * 512, depth, 512, 16, 32)
    block.ctrl = m.CTRL_INGEST_EN
    return block


def test_gap_and_invalid_row():
    block = ingest_block()
    ranges = block.counters[m.CNT_INVALID_RANGE]
    block.packet(0, 1000)
    block.packet(0, 1003, "short")
    check(block.ring.ranges == [(0, 1001, 1003)] and (ranges.lo, ranges.hi) == (1, 1),
          "a gap and the short row after it are one range: %s" % block.ring.ranges)
    block.packet(0, 1005, "long")
    check(block.ring.ranges[-1] == (0, 1004, 1005) and ranges.hi == 2,
          "a gap and a long row: %s" % block.ring.ranges)
    block.packet(0, 1006, "short")
    check(block.ring.ranges[-1] == (0, 1006, 1006) and ranges.hi == 3, "a short row alone")
    block.packet(0, 1008, contested=True)
    check(block.ring.ranges[-1] == (0, 1007, 1007) and (ranges.lo, ranges.hi) == (4, 4),
          "a gap and a row that may be refused count one range either way")
    block.packet(0, 1009, contested=True)
    check((ranges.lo, ranges.hi) == (4, 5), "a refused row alone may add a range")


def test_range_table_full():
    block = ingest_block()
    for unit in range(8):
        for beam in range(4):
            base = 1000 + 4 * unit
            block.packet(beam, base)
            block.packet(beam, base + 2, "short" if (unit + beam) % 2 else "long")
            block.packet(beam, base + 3)
    check(len(block.ring.ranges) == 32 and block.counters[m.CNT_INVALID_RANGE].lo == 32,
          "32 pairs fill the table")
    check(all(b.oldest == 1000 for b in block.ring.beams[:4]), "nothing retired yet")
    for i in range(6):
        block.packet(4, 1000 + 2 * i)
    check([b.oldest for b in block.ring.beams[:4]] == [1007, 1003, 1003, 1003],
          "five new ranges retire the five oldest pairs: %s"
          % [b.oldest for b in block.ring.beams[:4]])


def test_invalid_row_issued():
    block = ingest_block(depth=8)
    for seq in range(1000, 1010):
        block.packet(0, seq)
    block.packet(0, 1010, "short")
    ring = block.ring.beams[0]
    check(ring.issued == 1011 and ring.oldest == 1003,
          "a short row advances issued and oldest valid: %d %d" % (ring.issued, ring.oldest))


def test_reset_clears_parameters():
    from hvf_block import Block
    block = Block(m.Build("hvf"))
    base = m.BANK_BASE[1]
    for offset, data in ((m.TBL_DELAY + 8, 0x123456), (m.TBL_C_MAX, 77), (m.TBL_WINDOW, 0x40002),
                         (m.TBL_EDGE + 4, 300), (m.TBL_REF_DELAY + 8, 999)):
        check(not block.apb_write(base + offset, data), "bank 1 write at 0x%x" % offset)
    block.reset()
    reads = [block.apb_read(base + offset)["value"] for offset in
             (m.TBL_DELAY + 8, m.TBL_C_MAX, m.TBL_WINDOW, m.TBL_EDGE + 4, m.TBL_REF_DELAY + 8)]
    check(reads == [0x123456, 0, 0, 0, 0],
          "reset keeps the channel tables and clears the rest: %s" % reads)


def test_delay_mode_register():
    bank = m.Bank(m.Build("hvf"))
    check(bank.decode(0xF01C) == ("param", "delay_mode"), "DELAY_MODE at 0xF01C")
    bank.write("param", "delay_mode", 0xFFFFFFFF)
    check(bank.read("param", "delay_mode") == 1, "DELAY_MODE holds one bit")


# tails

def test_tail_formula():
    for tail, scale, want in ((0, m.SCALE_ONE, 0), (37, 0, 0), (37, m.SCALE_ONE, 37),
                              (4, 0x4000, 1), (4, 0x4001, 2), (3, 0x5555, 1), (3, 0x5556, 2),
                              (1023, 1, 1), (1023, m.SCALE_ONE - 1, 1023)):
        check(m.subband_tail(tail, scale) == want,
              "X of tail %d scale 0x%x is %d" % (tail, scale, m.subband_tail(tail, scale)))
    rng = np.random.default_rng(11)
    for tail, scale in zip(rng.integers(0, 1024, 200), rng.integers(0, m.SCALE_ONE + 1, 200)):
        want = math.ceil(int(tail) * int(scale) / 65536.0)
        check(m.subband_tail(tail, scale) == want,
              "X rounds up at tail %d scale %d" % (tail, scale))


def tail_bank(mode=m.DELAY_NEAREST, f=0):
    bank = hand_bank(mode, f)
    bank.scale[:4] = [m.SCALE_ONE, 0x8000, 0x2000, 0]
    return bank


def test_tail_registers():
    from hvf_block import Block
    build = m.Build("hvf")
    bank = m.Bank(build)
    check(bank.decode(0xF180) == ("tail", 0) and bank.decode(0xF1BC) == ("tail", 15)
          and bank.decode(0xF1C0) is None, "TAIL of 16 entries at 0xF180")
    check(bank.decode(0xF300) == ("scale", 0) and bank.decode(0xF33C) == ("scale", 15)
          and bank.decode(0xF340) is None, "SCALE up to HVF_SUBBANDS only")
    check(m.Bank(m.Build("hvf_narrow")).decode(0xF37C) == ("scale", 31), "32 scales narrow")
    bank.write("tail", 3, 0xABCD1234)
    check(bank.window[3].tail == 0x1234 and bank.read("tail", 3) == 0x1234, "TAIL holds [15:0]")

    block = Block(build)
    base = m.BANK_BASE[1]
    refused = block.counters[m.CNT_APB_REFUSED].lo
    check(block.apb_write(base + m.TBL_SCALE + 8, m.SCALE_ONE + 1), "SCALE 0x10001 refused")
    check(block.apb_write(base + m.TBL_SCALE + 8, 0x1FFFF), "SCALE 0x1FFFF refused")
    check(block.counters[m.CNT_APB_REFUSED].lo == refused + 2 and not block.banks[1].written,
          "refused SCALE writes counted, bank not marked written")
    check(not block.apb_write(base + m.TBL_SCALE + 8, m.SCALE_ONE), "SCALE 1.0 taken")
    check(block.apb_read(base + m.TBL_SCALE + 8)["value"] == m.SCALE_ONE, "SCALE reads back")
    check(not block.apb_write(base + m.TBL_TAIL + 4, 500), "TAIL write")
    block.reset()
    reads = [block.apb_read(base + off)["value"] for off in (m.TBL_SCALE + 8, m.TBL_TAIL + 4)]
    check(reads == [0, 0], "reset clears SCALE and TAIL: %s" % reads)

    bank = tail_bank()
    bank.scale[5] = m.SCALE_ONE
    check(bank.scale_max() == m.SCALE_ONE, "SCALE_max of the active subbands")
    bank.scale[0] = 0x9000
    check(bank.scale_max() == 0x9000, "a scale beyond SUBBANDS is not counted")
    bank.subbands = 6
    check(bank.scale_max() == m.SCALE_ONE, "SCALE_max follows SUBBANDS")


def test_tail_validity():
    for name, width in (("hvf", 1024), ("hvf_narrow", 32)):
        build = m.Build(name)
        check(m.Window(8, 2, 2, 0, width - 8).valid(build), "on + tail at the maximum, %s" % name)
        check(not m.Window(8, 2, 2, 0, width - 7).valid(build), "one row over, %s" % name)
    bank = tail_bank()
    bank.window[1] = m.Window(4, 2, 2, 0, 1021)
    ring = m.RingState()
    ring.beams[0].start(1000)
    cand = m.Candidate(1010, 0, 1, 0, 100, 1)
    check(m.admission(cand, True, bank, m.Build("hvf"), 4096, 16, ring)[0] == m.DROP_BAD_PARAM,
          "on + tail above the maximum window is BAD_PARAM")


def test_tail_row_range():
    build = m.Build("hvf")
    bank = tail_bank()
    bank.window[0] = m.Window(4, 16, 16, 2, 100)
    bank.c_max = (11 << 20) // 4
    cand = m.Candidate(1050, 1, 0, 0, 100, 1)
    window = bank.window[0]
    check(m.longest_tail(bank, window) == 100, "X_max at SCALE_max 1.0")
    first, last, big_d = m.row_range(cand, window, bank.c_max, m.DELAY_NEAREST,
                                     m.longest_tail(bank, window))
    check((first, last, big_d) == (1032, 1174, 3), "row range with the whole tail")
    # every scale below 1.0: X_max = ceil(100 * 0.75) = 75, not TAIL
    bank.scale[:4] = [0xC000, 0x8000, 0x2000, 0]
    check(m.longest_tail(bank, window) == 75, "X_max from SCALE_max below 1.0")
    ring = m.RingState()
    ring.beams[0].start(1000)
    ring.beams[0].expected = ring.beams[0].issued = ring.beams[0].committed = 1300
    # 3 + 4 + 75 + 32 + 4 = 118 rows
    check(m.admission(cand, True, bank, build, 134, 16, ring) == (m.DROP_NONE, 1032, 1149, 3),
          "118 rows admitted")
    check(m.admission(cand, True, bank, build, 133, 16, ring)[0] == m.DROP_TOO_LONG,
          "TOO_LONG from the tail alone")
    ring.beams[0].committed = 1149 - 140
    check(m.admission(cand, True, bank, build, 140, 0, ring)[0] == m.DROP_FUTURE,
          "FUTURE on the last tail row")
    bank.scale[:] = 0
    ring.beams[0].committed = 1300
    check(m.admission(cand, True, bank, build, 60, 16, ring)[0] == m.DROP_NONE
          and m.row_range(cand, window, bank.c_max, m.DELAY_NEAREST,
                          m.longest_tail(bank, window))[1] == 1074,
          "a tail that no subband gets changes nothing")


def test_tail_spans():
    bank = tail_bank(m.DELAY_LINEAR, 0)
    bank.window[0] = m.Window(4, 16, 16, 2, 10)
    cand = m.Candidate(1050, 1, 0, 0, 100, 1)
    delays = np.repeat(np.arange(4, dtype=np.int64), 32)
    spans = m.subband_spans(bank, cand, bank.window[0], delays)
    # X = 10, 5, 2, 0; last = dmax + on + X + 1 + 2 + 16 - 1
    check(spans == [(-18, 32), (-17, 28), (-16, 26), (-15, 25)], "spans with tails %s" % spans)
    check(bank.tails(bank.window[0]) == [10, 5, 2, 0], "X_j of the bank")


def brute_subband(bank, window, cand, delays, fractions, sb, rows):
    """F, Q, P, T, n and x of a subband by a loop over channels and rows,
    weights from the formulas of the specification, every channel unmasked."""
    mode = bank.delay_mode
    tail = m.subband_tail(window.tail, int(bank.scale[sb]))
    w_on = window.on + tail
    extra = 1 if mode == m.DELAY_LINEAR else 0
    big_n = window.pre + window.post
    total = {"f": 0, "q": 0, "p": 0, "t": 0}
    for k in range(sb * bank.sb_channels, (sb + 1) * bank.sb_channels):
        f = int(fractions[k]) if mode == m.DELAY_LINEAR else 0
        s_on = s_1 = s_2 = moment = 0
        for p in range(-(window.guard + window.pre), w_on + extra + window.guard + window.post):
            x = int(rows(cand.seq + int(delays[k]) + p)[k])
            if 0 <= p < w_on + extra:
                if mode == m.DELAY_LINEAR and p == 0:
                    a = 256 - f
                elif p == w_on:
                    a = f
                else:
                    a = 256
                s_on += a * x
                moment += (a * (2 * p - w_on + 1) - 2 * f * (p >= 1)) * x
            elif p < -window.guard or p >= w_on + extra + window.guard:
                s_1 += x
                s_2 += x * x
        g = int(bank.gain[cand.beam * bank.build.gain_groups + k // m.GAIN_GROUP])
        v = big_n * s_2 - s_1 * s_1
        total["f"] += g * (big_n * s_on - 256 * w_on * s_1)
        total["q"] += g * g * v
        total["p"] += g * g * v * f * (256 - f)
        total["t"] += big_n * g * moment
    return total, tail


def test_tail_integration():
    rng = np.random.default_rng(5)
    cand = m.Candidate(2000, 3, 0, 0, 1, 1)
    table = {r: rng.integers(0, 256, 4096).astype(np.uint8) for r in range(1900, 2100)}
    for mode in (m.DELAY_NEAREST, m.DELAY_LINEAR):
        bank = tail_bank(mode, 0)
        bank.mask_mult = 0xFFFF
        bank.delay[:128] = rng.integers(0, 6 << 20, 128)
        bank.c_max = int(bank.delay[:128].max())
        bank.gain[:] = rng.integers(1, 600, len(bank.gain))
        window = m.Window(3, 5, 4, 2, 9)
        big_d = m.largest_delay(cand.dm, bank.c_max, mode)
        delays, _ = m.channel_delays(bank, cand.dm, big_d)
        fractions = m.channel_fractions(bank, cand.dm)
        for j in range(4):
            res = m.integrate_subband(bank, 0, cand, window, delays, j, lambda r: table[r])
            want, tail = brute_subband(bank, window, cand, delays, fractions, j,
                                       lambda r: table[r])
            check(res.n == 32 and res.tail == tail
                  and (res.f, res.q, res.p, res.t) == (want["f"], want["q"], want["p"], want["t"]),
                  "mode %d subband %d tail %d: F %d Q %d T %d, loop F %d Q %d T %d"
                  % (mode, j, tail, res.f, res.q, res.t, want["f"], want["q"], want["t"]))


def test_tail_zero():
    """Tail 0, or every SCALE 0, gives the sums, spans and ranges of a bank without tails."""
    rng = np.random.default_rng(8)
    cand = m.Candidate(2000, 2, 0, 0, 1, 1)
    table = {r: (rng.integers(0, 100, 4096) + 100 * (2000 <= r < 2020)).astype(np.uint8)
             for r in range(1900, 2100)}
    ring = m.RingState()
    ring.beams[0].start(1900)
    ring.beams[0].expected = ring.beams[0].issued = ring.beams[0].committed = 2100
    for mode in (m.DELAY_NEAREST, m.DELAY_LINEAR):
        plain = hand_bank(mode, 0)
        plain.delay[:128] = rng.integers(0, 5 << 20, 128)
        plain.c_max = int(plain.delay[:128].max())
        plain.mask_mult = 3 * 256
        plain.edge[0] = 300
        del plain.scale
        base = m.Window(4, 6, 6, 1)
        big_d = m.largest_delay(cand.dm, plain.c_max, mode)
        delays, _ = m.channel_delays(plain, cand.dm, big_d)
        before = [m.integrate_subband(plain, 0, cand, base, delays, j, lambda r: table[r])
                  for j in range(4)]
        for tail, scales in ((0, [m.SCALE_ONE, 0x8000, 3, 0x10000]), (200, [0, 0, 0, 0])):
            bank = hand_bank(mode, 0)
            bank.delay[:] = plain.delay
            bank.c_max, bank.mask_mult = plain.c_max, plain.mask_mult
            bank.scale[:4] = scales
            window = m.Window(4, 6, 6, 1, tail)
            bank.window[0] = window
            plain.window[0] = base
            check(m.admission(cand, True, bank, bank.build, 4096, 16, ring)
                  == m.admission(cand, True, plain, plain.build, 4096, 16, ring),
                  "admission unchanged, tail %d" % tail)
            check(m.subband_spans(bank, cand, window, delays)
                  == m.subband_spans(plain, cand, base, delays), "spans unchanged")
            after = []
            for j in range(4):
                res = m.integrate_subband(bank, 0, cand, window, delays, j, lambda r: table[r])
                after.append(res)
                old = before[j]
                res.settle_arrival(window.on + res.tail, 300, mode)
                old.settle_arrival(base.on, 300, mode)
                check(res.to_json() == old.to_json(), "subband %d unchanged, tail %d" % (j, tail))
                if res.f > 0 and res.q > 0:
                    check(m.log_domain(res, window) == m.log_domain(old, base),
                          "weight unchanged")
                check(m.arrival(res, window) == m.arrival(old, base)
                      and m.arrival(res, window)[1] > 0, "arrival unchanged")
            refs = [100 << 20, 300 << 20, 500 << 20, 700 << 20]
            new = m.dm_fit_subbands(after, window, refs, m.DELAY_LINEAR, 1)
            check(new.count == 4 and new.to_json()
                  == m.dm_fit_subbands(before, base, refs, m.DELAY_LINEAR, 1).to_json(),
                  "DM fit unchanged")


def test_tail_widths_downstream():
    """U, U_T, A, the ARRIVAL compare and the DM fit take W_j."""
    window = m.Window(4, 6, 6, 1)
    sb = m.SubbandResult()
    sb.f, sb.q, sb.p, sb.t, sb.n = 5000 << 8, 1 << 20, 3 << 30, 40000 << 8, 32
    sb.tail = 6
    wide = m.Window(10, 6, 6, 1)
    check(m.variance_term(sb.q, sb.p, window, 6) == m.variance_term(sb.q, sb.p, wide),
          "U of W_j")
    check(m.arrival_terms(sb.f, sb.q, sb.p, window, 6) == m.arrival_terms(sb.f, sb.q, sb.p, wide),
          "U_T and A of W_j")
    u = (1 << 15) * 10 * 22 * sb.q - 12 * sb.p
    y, w = m.log_domain(sb, window)
    check(abs(w - (sb.f * math.log(2)) ** 2 * 11 / (2 * u)) < 1e-12 * w, "weight with W_j = 10")
    tau, weight, _ = m.arrival(sb, window)
    u_t = (1 << 15) * 10 * sb.q - 3 * sb.p
    a = 12 * 99 * u_t / 6.0
    want = 11 * float(sb.f) ** 2 / (a + 2 * tau * tau * u)
    check(tau == 4.0 and abs(weight - want) < 1e-12 * want, "arrival weight with W_j = 10")
    # 256 |T| > (256 W - 2 E) F: 256 * 40000 against (2560 - 2E) * 5000 at W = 10, and at W = 4
    check(not m.arrival_rule(sb.f, sb.q, sb.t, 10, 256, m.DELAY_NEAREST)
          and m.arrival_rule(sb.f, sb.q, sb.t, 10, 257, m.DELAY_NEAREST)
          and m.arrival_rule(sb.f, sb.q, sb.t, 4, 0, m.DELAY_NEAREST), "ARRIVAL compare at W_j")
    # a subband of on = 1 with a tail is not W = 1
    one = m.Window(1, 6, 6, 1)
    check(m.arrival(sb, one)[1] > 0 and not m.arrival_rule(sb.f, sb.q, 0, 7, 0, m.DELAY_LINEAR),
          "on = 1 with a tail of 6 has an arrival")
    sb.tail = 1
    check(m.arrival_rule(sb.f, sb.q, 0, 2, 0, m.DELAY_LINEAR)
          and m.arrival(sb, one)[1] > 0, "W_j = 2 is ARRIVAL in linear mode")
    sb.tail = 0
    check(m.arrival(sb, one) == (0.0, 0.0, 0.0), "W_j = 1 has no arrival")


def test_tail_dm_fit():
    """tau' = tau + X_j / 2: tau 0.5 in both subbands, tails 4 and 0."""
    window = m.Window(6, 4, 4, 0)
    subbands = []
    for tail in (4, 0):
        sb = m.SubbandResult()
        sb.f, sb.q, sb.t, sb.n = 256, 1000, 256, 32
        sb.tail = tail
        subbands.append(sb)
    res = m.dm_fit_subbands(subbands, window, [1 << 20, 3 << 20], m.DELAY_LINEAR, 1)
    # tau' = 2.5 at r = 1 and 0.5 at r = 3: b = -1, a = 3.5, arrival on / 2 + a
    check(abs(res.offset + 1.0) < 1e-12 and abs(res.arrival - 6.5) < 1e-12
          and abs(res.chi2) < 1e-12, "DM fit on tau + X / 2: %s" % res.to_json())


def test_scattered_burst():
    from scipy.integrate import quad
    tables = hvf_stim.Tables(m.Build("hvf"), 4, 32, delay_mode=m.DELAY_LINEAR)
    times = hvf_stim.scattering_times(tables, 3.0)
    check(abs(times.max() - 3.0) < 1e-12 and times.min() < 3.0 * 0.5, "tau_s grows toward f_low")
    arrivals = np.full(128, 10.3)
    amplitude = np.full(128, 7.0)
    for placement, fwhm in (("box", None), ("gauss", 1.5)):
        plain = Burst(0, 0, 1, 0, amplitude, None, 2, placement=placement, arrivals=arrivals,
                      fwhm=fwhm)
        cold = Burst(0, 0, 1, 0, amplitude, None, 2, placement=placement, arrivals=arrivals,
                     fwhm=fwhm, scattering=np.zeros(128))
        hot = Burst(0, 0, 1, 0, amplitude, None, 2, placement=placement, arrivals=arrivals,
                    fwhm=fwhm, scattering=times)
        lags = range(-20, 200)
        check(max(np.abs(plain.signal(r) - cold.signal(r)).max() for r in lags) < 1e-12,
              "%s: no scattering is the plain pulse" % placement)
        total = sum(hot.signal(r) for r in lags)
        check(np.abs(total - 14.0).max() < 1e-9, "%s: scattering keeps the fluence" % placement)
        centroid = sum((r + 0.5) * hot.signal(r) for r in lags) / total
        check(np.abs(centroid - hot.centres()).max() < 0.02,
              "%s: centroid late by tau_s" % placement)
        scale = times[-1]
        sigma = (fwhm or 1.0) / hvf_stim.FWHM_SIGMA

        def profile(t):
            if placement == "box":
                inner = lambda u: 0.0 if u < 0 else math.exp(-u / scale) / scale
                lo, hi = max(0.0, t - 12.3), max(0.0, t - 10.3)
                return 7.0 * quad(inner, lo, hi)[0] if hi > lo else 0.0
            centre = 11.3
            return 14.0 * quad(lambda u: math.exp(-u / scale) / scale * math.exp(
                -0.5 * ((t - u - centre) / sigma) ** 2) / (sigma * math.sqrt(2 * math.pi)),
                0.0, 60.0, limit=200)[0]
        for r in (9, 10, 11, 13, 18):
            want = quad(profile, r, r + 1, limit=200)[0]
            check(abs(hot.signal(r)[-1] - want) < 1e-6,
                  "%s: row %d %.9f, integral %.9f" % (placement, r, hot.signal(r)[-1], want))


def main():
    for name, fn in sorted(globals().items()):
        if name.startswith("test_"):
            fn()
    if failures:
        print("Error: %d model checks failed" % failures)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
