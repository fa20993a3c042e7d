"""Floating-point pile-up corrected ranging, to bound the fixed-point range error."""

import math

import numpy as np

from kl_model import BINS, C_MAX


def corrected(h, n, prm, pileup_en):
    """Corrected counts in count units, -N ln(1 - h/D) per bin."""
    h = np.asarray(h, dtype=np.float64)
    if not pileup_en:
        return h.copy()
    s = np.concatenate(([0.0], np.cumsum(h)[:-1]))
    d = n - s
    c = np.zeros(BINS)
    cut = np.nonzero((d < prm.pileup_dmin) | ((h > 0) & (d <= h)))[0]
    live = np.arange(BINS) < (cut[0] if cut.size else BINS)
    calc = live & (h > 0)
    c[calc] = -n * np.log1p(-h[calc] / d[calc])
    return c


def filtered(c, prm):
    padded = np.concatenate(([0.0], c, [0.0, 0.0]))
    w0, w1, w2, w3 = prm.taps
    return (w0 * padded[0:BINS] + w1 * padded[1:BINS + 1] + w2 * padded[2:BINS + 2]
            + w3 * padded[3:BINS + 3])


def echo_position(y, i, prm):
    """Bin position of the echo at bin i after the parabola and range offset.

    Returns (position in bins, True when i is a float maximum).
    """
    left = y[i - 1] if i > 0 else 0.0
    right = y[i + 1] if i + 1 < BINS else 0.0
    den = 2.0 * (2.0 * y[i] - left - right)
    is_peak = den > 0.0
    offset = (right - left) / den if is_peak else 0.0
    offset = max(-0.5, min(0.5, offset))
    return i + offset - prm.range_offset / 16.0, is_peak


class FloatRanging:
    """Float ranging of one pixel's raw histogram."""

    def __init__(self, h, span, prm, pileup_en):
        self.prm = prm
        n = float(min(span, 4095) * prm.spad_count)
        self.c = corrected(h, n, prm, pileup_en)
        self.y = filtered(self.c, prm)

    def position(self, i):
        return echo_position(self.y, i, self.prm)

    def range_half_mm(self, i):
        pos, _ = self.position(i)
        return pos * self.prm.range_scale / 128.0

    def error_bins(self, i, reported_range):
        """Reported range minus float range, in bins."""
        pos, is_peak = self.position(i)
        if self.prm.range_scale == 0:
            return math.nan, is_peak
        reported = reported_range * 128.0 / self.prm.range_scale
        return reported - pos, is_peak


def rms(values):
    if not values:
        return math.nan
    return math.sqrt(sum(v * v for v in values) / len(values))
