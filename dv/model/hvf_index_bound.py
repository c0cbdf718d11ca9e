#!/usr/bin/env python3
"""Worst index deviation from errors of y over the accepted bursts.

G = sum |c_i| of the index coefficients depends only on the abscissae and the
relative weights, which follow the spectrum when every subband has the same
noise. The derivation is in the fixed-point chapter.
"""

import itertools

import numpy as np

LOGFREQ_FRAC = 14
SB_CHANNELS = 32
SUBBANDS = (4, 8, 16, 32, 64)
INDEX = np.linspace(-10.0, 10.0, 21)
WEIGHT_FLOOR = 2.0 ** -31

# per-subband part of the error of y (log2 F and log2 n), and what the fit
# adds: 2^-15 from the solve and 2^-17 from rounding the index
ERROR_16 = (0.29 + 0.25) * 2.0 ** -15
ERROR_20 = 2 * 2.0 ** -19
FIT_ERROR = 2.0 ** -15 + 2.0 ** -17


def band(subbands, low, high, reference):
    """Channel log-frequencies of a band, one row per subband."""
    channels = subbands * SB_CHANNELS
    freq = high - (np.arange(channels) + 0.5) * (high - low) / channels
    return np.log2(freq / reference).reshape(subbands, SB_CHANNELS)


def span(subbands, centre, width):
    """Log-frequencies of the fit unit test's tables."""
    x = centre + width * ((np.arange(subbands) + 0.5) / subbands - 0.5)
    return np.repeat(x[:, None], SB_CHANNELS, axis=1)


def gain(channels, index, curvature, terms):
    shape = 2.0 ** (index * channels + curvature * channels ** 2)
    weight = shape.sum(axis=1) ** 2
    weight /= weight.max()
    x = np.floor(channels.mean(axis=1) * 2 ** LOGFREQ_FRAC + 0.5) / 2 ** LOGFREQ_FRAC
    keep = weight >= WEIGHT_FLOOR
    if keep.sum() < terms:
        return 0.0
    a = np.vstack([x[keep] ** k for k in range(terms)]).T
    normal = a.T @ (weight[keep, None] * a)
    if np.linalg.cond(normal) > 1e14:
        return 0.0
    coefficients = np.linalg.solve(normal, (a * weight[keep, None]).T)[1]
    return float(np.abs(coefficients).sum())


def worst(tables, curvatures, terms):
    best = (0.0, None)
    for (name, channels), index, curvature in itertools.product(tables, INDEX, curvatures):
        g = gain(channels, index, curvature, terms)
        if g > best[0]:
            best = (g, f"{name}, index {index:+.0f}, curvature {curvature:+.0f}")
    return best


def main():
    lband = [(f"{k} subbands, reference {r} GHz", band(k, 1.2, 1.5, r))
             for k in SUBBANDS for r in (1.2, 1.25, 1.3, 1.35, 1.4, 1.45, 1.5)]
    offset = [(f"{k} subbands, reference {r} GHz", band(k, 1.2, 1.5, r))
              for k in SUBBANDS for r in (1.0, 2.0)]
    unit = [(f"{k} subbands, span {w}, centre {c:+.1f}", span(k, c, w))
            for k in SUBBANDS for w in (0.15, 0.3, 0.6, 1.4)
            for c in (-0.6, -0.3, 0.0, 0.3, 0.6)]
    cases = (
        ("L-band, reference in the band", lband, 30.0),
        ("L-band, reference at 1 or 2 GHz", offset, 20.0),
        ("fit unit test tables", unit, 4.0),
    )
    for title, tables, limit in cases:
        for terms, curvatures in ((2, [0.0]), (3, np.linspace(-limit, limit, 9))):
            g, where = worst(tables, curvatures, terms)
            mode = "power law" if terms == 2 else "running power law"
            print(f"{title}, {mode}: G {g:.0f} ({where}), "
                  f"bound {g * ERROR_16 + FIT_ERROR:.4f} with 16 fraction bits, "
                  f"{g * ERROR_20 + FIT_ERROR:.4f} with 20")


if __name__ == "__main__":
    main()
