"""Checks of the reference model against hand-worked cases and against
independent NumPy routines."""

import math
import sys

import numpy as np
import scipy.optimize

import hvf_model as m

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
    # per channel: S_on = 50, S_1 = 40, S_2 = 400; X = 4 * 50 - 2 * 40; V = 0
    check(res.f == 32 * 120 and res.q == 0 and res.n == 32, "flat subband sums")
    check(res.neg and not res.flags, "Q = 0 marks NEG, set once the other flags are known")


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
