#!/usr/bin/env python3
"""Self-tests of the reference model on hand-worked values; runs with or without pytest."""

import io
import math
import os
import random
import sys
import tempfile
from contextlib import redirect_stdout
from decimal import ROUND_FLOOR, Decimal, getcontext

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np
from dataclasses import replace  # noqa: E402

import kl_check  # noqa: E402
import kl_check_regs  # noqa: E402
import kl_float  # noqa: E402
import kl_model as km  # noqa: E402


# Tables

def test_seed_table():
    # 2^24 // 129 = 130055, (130055 + 1) >> 1
    assert km.SEED[0] == 65028
    # 2^24 // 193 = 86928
    assert km.SEED[32] == 43464
    # 2^24 // 255 = 65793
    assert km.SEED[63] == 32897
    assert len(km.SEED) == 64


def test_log_table():
    # -ln(64/128) * 2^24 = 11629079.97
    assert km.LM[0] == 11629080
    # -ln(65/128) * 2^24 = 11368962.88
    assert km.LM[1] == 11368963
    # -ln(80/128) * 2^24 = 7885352.41
    assert km.LM[16] == 7885352
    # -ln(96/128) * 2^24 = 4826504.27
    assert km.LM[32] == 4826504
    # -ln(127/128) * 2^24 = 131586.68
    assert km.LM[63] == 131587
    assert km.LM[64] == 0
    assert len(km.LM) == 65
    # every entry against a long-hand logarithm, none near a rounding tie
    getcontext().prec = 40
    for k in range(65):
        exact = -(Decimal(64 + k) / Decimal(128)).ln() * (1 << 24)
        assert km.LM[k] == int((exact + Decimal("0.5")).to_integral_value(rounding=ROUND_FLOOR)), k
        assert k == 64 or abs(exact % 1 - Decimal("0.5")) > Decimal("0.001"), k


# Pass 1

def test_coates_value():
    # N = 64, S = 0, h = 16: D = 64, p = 6, m = 65536, s = 0, X0 = 65028,
    # E = 131072 - 65028 = 66044, X1 = 65028 * 66044 >> 16 = 65532,
    # R = (16 * 65532 << 8) >> 6 = 4194048 < 2^23, V = 2^24 - R = 12583168, e = 0,
    # k = 96 & 63 = 32, f = 256, L = 4826504 - ((4826504 - 4652646) * 256 >> 17) = 4826165,
    # c = 64 * 4826165 >> 20 = 294
    assert km.reciprocal_scalar(64) == (6, 65532)
    assert km.LM[33] == 4652646
    assert km.log_scalar(16, 64) == 4826165
    assert km.coates_scalar(16, 64, 64) == 294
    prm = km.Params()
    h = np.zeros(km.BINS, dtype=np.int64)
    h[10] = 16
    c, _, pileup, cut = km.pass1_correct(h, 64, prm, 1)
    assert c[10] == 294 and pileup == 0 and cut == km.BINS
    assert c.sum() == 294
    # float value 64 * -ln(0.75) * 16 = 294.6
    assert abs(294 - 64 * -math.log(0.75) * 16) < 1.0


def test_coates_second_bin():
    # h = 8 at bin 0, h = 8 at bin 1, N = 64: bin 1 has D = 56.
    # p = 5, m = 56 << 11 = 114688, s = (114688 >> 10) & 63 = 48, X0 = SEED[48]
    # 2^24 // 225 = 74565 -> X0 = 37283
    assert km.SEED[48] == 37283
    # m * X0 >> 16 = 65245, E = 65827, X1 = 37283 * 65827 >> 16 = 37448
    assert km.reciprocal_scalar(56) == (5, 37448)
    # R = (8 * 37448 << 8) >> 5 = 2396672, V = 14380544, e = 0, k = 109 & 63 = 45,
    # f = 14380544 - 109 * 2^17 = 93696
    assert km.LM[45] == 2695803 and km.LM[46] == 2542585
    # L = 2695803 - (153218 * 93696 >> 17) = 2586277, c = 64 * 2586277 >> 20 = 157
    assert km.log_scalar(8, 56) == 2586277
    assert km.coates_scalar(8, 56, 64) == 157


def test_coates_near_cutoff():
    # h = 63, D = 64: R = 63 * 65532 * 4 = 16514064 >= 2^23, so V comes from D - h = 1:
    # V = (65532 << 8) >> 6 = 262128, 18 bits, e = 6, M = 16776192, k = 127 & 63 = 63,
    # f = 16776192 - 127 * 2^17 = 130048,
    # L = 6 * 11629080 + 131587 - (131587 * 130048 >> 17) = 69775509 (4.15894, ln 64 = 4.15888)
    assert km.log_scalar(63, 64) == 69775509
    # c = 64 * 69775509 >> 20 = 4258, float 4258.7
    assert km.coates_scalar(63, 64, 64) == 4258
    # h = 4095, D = 4096, N = 65535: N L >> 20 = 8721933, saturated
    assert (65535 * km.log_scalar(4095, 4096)) >> 20 > km.C_MAX
    assert km.coates_scalar(4095, 4096, 65535) == km.C_MAX


def test_coates_small_ratio():
    # h = 1, D = N = 65535: p = 15, X1 = 32768, R = 256, V = 2^24 - 256, e = 0, k = 63,
    # f = 130816, L = 131587 - (131587 * 130816 >> 17) = 258 against 256.006,
    # the largest relative error of the log (0.78 %)
    assert km.reciprocal_scalar(65535) == (15, 32768)
    assert km.log_scalar(1, 65535) == 258
    # c = 65535 * 258 >> 20 = 16, one count
    assert km.coates_scalar(1, 65535, 65535) == 16


def scalar_pass1(h, n, dmin):
    """Bin-by-bin pass 1 as the document words it."""
    c = []
    s = 0
    cut = False
    flag = 0
    for count in h:
        d = n - s
        if cut or d < dmin or (count > 0 and d <= count):
            cut = True
            flag = 1
            c.append(0)
        elif count == 0:
            c.append(0)
        else:
            c.append(km.coates_scalar(int(count), int(d), n))
        s += int(count)
    return c, flag


def test_pass1_matches_scalar():
    rng = np.random.default_rng(7)
    for n, dmin, rate in ((64, 8, 0.02), (1024, 8, 0.3), (6400, 0, 2.0), (65520, 100, 40.0),
                          (16, 0, 0.01)):
        h = np.minimum(rng.poisson(rate, km.BINS), 4095)
        c, _, flag, _ = km.pass1_correct(h, n, km.Params(pileup_dmin=dmin), 1)
        expected, expected_flag = scalar_pass1(h, n, dmin)
        assert c.tolist() == expected and flag == expected_flag, (n, dmin)


def test_gain_codes():
    h = np.zeros(km.BINS, dtype=np.int64)
    h[0] = 48
    h[1] = 8
    # N = 64: bin 0 has D = 64, gain 1.0 (g = 4); bin 1 has D = 16, gain 4.0 (g = 16);
    # from bin 2 on D = 8, gain 8.0 (g = 32), and with PILEUP_DMIN = 9 bin 2 is cut off
    _, gain, flag, cut = km.pass1_correct(h, 64, km.Params(pileup_dmin=9), 1)
    assert gain[0] == 4 and gain[1] == 16 and cut == 2 and flag == 1
    assert gain[2] == 255 and gain[2047] == 255
    _, gain, _, cut = km.pass1_correct(h, 64, km.Params(pileup_dmin=8), 1)
    assert cut == km.BINS and gain[2] == 32 and gain[2047] == 32
    _, gain, _, _ = km.pass1_correct(h, 64, km.Params(), 0)
    assert (gain == 4).all()
    assert km.SQRT_GAIN[4] == 16 and km.SQRT_GAIN[16] == 32 and km.SQRT_GAIN[255] == 128
    assert km.RECIP[1] == 65536 and km.RECIP[8] == 8192 and km.RECIP[60] == 1092


# Error bound: L within 1 % of -ln(1 - h/D), c within 1 % plus 1/16 count of
# -N ln(1 - h/D) unless it saturates
LOG_BOUND = 0.01
C_SLACK = 1.0 / 16.0


def log_error(h, d, log_value):
    exact = -np.log1p(-h / d)
    return np.abs(log_value / float(1 << 24) - exact) / exact


def check_c_bound(h, d, n, c):
    exact = -n * np.log1p(-h / d)
    unsaturated = (n * km.log_array(h, d, *km.reciprocal_array(d))) >> km.C_SHIFT
    live = unsaturated <= km.C_MAX
    excess = np.abs(c / 16.0 - exact) - (LOG_BOUND * exact + C_SLACK)
    assert (c[~live] == km.C_MAX).all()
    worst = int(np.argmax(np.where(live, excess, -np.inf)))
    assert excess[worst] <= 0.0, (int(h[worst]), int(d[worst]), int(n[worst]), int(c[worst]),
                                  float(exact[worst]))
    return int(live.sum())


def all_pairs(d_first, d_last):
    d = np.arange(d_first, d_last + 1, dtype=np.int64)
    h = np.arange(1, km.CNT_MAX + 1, dtype=np.int64)
    d_grid, h_grid = np.meshgrid(d, h)
    keep = h_grid < d_grid
    return h_grid[keep], d_grid[keep]


def last_sixty_fourth():
    """Every h in the last 1/64 of D before the cut-off (h = D - 1 at least), up to h = 4095."""
    pairs = [(h, d) for d in range(2, 4161)
             for h in range(min(d - 1, d - d // 64), min(d, km.CNT_MAX + 1))]
    h, d = np.array(pairs, dtype=np.int64).T
    return h, d


def test_log_bound_every_pair():
    # every h with every D up to 4,096, where the ratio reaches the cut-off
    h, d = all_pairs(2, 4096)
    p, x1 = km.reciprocal_array(d)
    error = log_error(h, d, km.log_array(h, d, p, x1))
    assert h.size == 4095 * 4096 // 2
    assert error.max() <= LOG_BOUND, float(error.max())


def test_log_bound_large_d():
    # every D above 4,096 with h = 1, 2, 4,095 and two random h
    rng = np.random.default_rng(11)
    d = np.arange(4097, 65536, dtype=np.int64)
    for h in (np.ones_like(d), 2 * np.ones_like(d), np.full_like(d, km.CNT_MAX),
              rng.integers(1, km.CNT_MAX + 1, d.size), rng.integers(1, 64, d.size)):
        error = log_error(h, d, km.log_array(h, d, *km.reciprocal_array(d)))
        assert error.max() <= LOG_BOUND, float(error.max())


def test_coates_bound_near_cutoff():
    # h in the last 1/64 of D, with N = D and with a random N up to 65,535
    h, d = last_sixty_fourth()
    assert h.size > 130000
    error = log_error(h, d, km.log_array(h, d, *km.reciprocal_array(d)))
    assert error.max() <= LOG_BOUND, float(error.max())
    rng = np.random.default_rng(5)
    checked = 0
    for n in (d.copy(), rng.integers(d, 65536), np.full_like(d, 65535)):
        c = km.coates_array(h, d, n)
        checked += check_c_bound(h, d, n, c)
    assert checked > 130000


def test_coates_bound_random():
    rng = np.random.default_rng(3)
    d = rng.integers(2, 65536, 200000)
    h = np.minimum(rng.integers(1, d), km.CNT_MAX)
    n = rng.integers(d, 65536)
    assert check_c_bound(h, d, n, km.coates_array(h, d, n)) > 190000


def test_scalar_matches_array():
    h, d = last_sixty_fourth()
    rng = np.random.default_rng(9)
    n = rng.integers(d, 65536)
    step = np.arange(h.size) % 7 == 0
    extra_h, extra_d = all_pairs(4090, 4096)
    h = np.concatenate((h[step], extra_h, [1, 1, 4095, 63, 8]))
    d = np.concatenate((d[step], extra_d, [65535, 2, 65535, 64, 56]))
    n = np.concatenate((n[step], np.full(extra_h.size, 65535), [65535, 2, 65535, 64, 64]))
    expected = km.coates_array(h, d, n)
    for index in range(h.size):
        value = km.coates_scalar(int(h[index]), int(d[index]), int(n[index]))
        assert value == expected[index], (int(h[index]), int(d[index]), int(n[index]))


def test_pileup_cutoff():
    prm = km.Params(pileup_dmin=2)
    h = np.zeros(km.BINS, dtype=np.int64)
    # N = 64: bin 100 takes 30 (D = 64), bin 101 takes 30 (D = 34, 30 < 34),
    # bin 102 takes 4 with D = 4 <= 4, so the pixel is cut off from bin 102
    h[100] = 30
    h[101] = 30
    h[102] = 4
    h[200] = 1
    h[300] = 5
    c, gain, pileup, cut = km.pass1_correct(h, 64, prm, 1)
    assert pileup == 1 and cut == 102
    assert c[102] == 0 and c[200] == 0 and c[300] == 0
    assert gain[102] == 255 and gain[101] == 8
    assert c[100] > 0 and c[101] > c[100]
    # without pile-up correction c = 16 h, nothing cut
    c0, _, pileup0, cut0 = km.pass1_correct(h, 64, prm, 0)
    assert pileup0 == 0 and cut0 == km.BINS and c0[300] == 80 and c0[102] == 64


def test_floor_rank():
    prm = km.Params()
    # block k gets mean 100 + (31 - k) * 16, so sorted ascending the means are
    # block 31, 30, ...; index 8 of 32 is block 23
    c = np.zeros(km.BINS, dtype=np.int64)
    for k in range(32):
        c[64 * k:64 * k + 64] = 100 + (31 - k) * 16
    assert km.noise_floor(c, prm, km.BINS) == 100 + 8 * 16
    # BLANK_END = 200 leaves out blocks 0 to 2 (bins up to 191), n = 29, index 7
    # among blocks 3..31 ascending: block 31, ..., index 7 is block 24
    prm2 = km.Params(blank_end=200)
    assert km.noise_floor(c, prm2, km.BINS) == 100 + 7 * 16
    # RANGE_LIMIT = 640 keeps blocks 0 to 10 (64 * 10 = 640), n = 11, index 2: block 8
    prm3 = km.Params(range_limit=640)
    assert km.noise_floor(c, prm3, km.BINS) == 100 + 23 * 16
    # a cut-off at bin 640 leaves out block 10 (no bin before the cut-off) and later:
    # blocks 0..9, index 2: block 7
    assert km.noise_floor(c, prm, 640) == 100 + 24 * 16
    # at bin 700, 60 bins of block 10 precede the cut-off, so it joins with mean
    # 64 * 436 * RECIP[60] >> 16 = 27904 * 1092 >> 16 = 464; ascending 452 (block 9),
    # 464 (block 10), 468 (block 8): index 2 of 11 is block 8
    assert km.noise_floor(c, prm, 700) == 100 + 23 * 16
    # no block in window
    assert km.noise_floor(c, prm, 0) == 0
    # mean is the block sum >> 6
    c4 = np.zeros(km.BINS, dtype=np.int64)
    c4[0] = 127
    c4[64:] = 1000
    assert km.noise_floor(c4, km.Params(range_limit=63), km.BINS) == 1


def test_threshold_numbers():
    # F = 160 (10 counts): Q = floor(sqrt(2560)) = 50, T = 160 + max(64 * 50 >> 4, 48) = 360
    assert km.isqrt(16 * 160) == 50
    prm = km.Params()
    assert (prm.thr_k * 50) >> 4 == 200


# Pass 2

def test_parabola():
    assert km.sub_bin(10, 20, 16) == 54  # 6 * 256 / 28 = 54.86
    assert km.sub_bin(16, 20, 10) == -54  # rounded towards zero
    assert km.sub_bin(10, 20, 10) == 0
    assert km.sub_bin(0, 5, 5) == 128  # flat top, half a bin
    assert km.sub_bin(3, 7, 2) == -14  # -256 / (2 * (14 - 5)) = -14.2


def test_range_and_clamp():
    prm = km.Params()
    # bin 100, d = 0: pos = 25600 + 128 = 25728, r = 25728 * 38373 >> 15 = 30128
    assert km.range_of(100, 0, prm) == (30128, 0)
    # a negative position clamps to 0
    far = km.Params(range_offset=0x7FFF)
    assert km.range_of(10, 0, far) == (0, 1)
    # r = -1 after the arithmetic shift also clamps
    tiny = km.Params(range_offset=1, range_scale=1)
    assert km.range_of(0, 0, tiny) == (0, 1)
    # top clamp
    big = km.Params(range_offset=-0x8000, range_scale=65535)
    assert km.range_of(2047, 128, big) == (km.RANGE_MAX, 1)
    # just inside: pos = 2047 * 256 + 128 = 524160, r = 524160 * 65535 >> 15 = 1048304
    assert km.range_of(2047, 0, km.Params(range_scale=65535)) == (1048304, 0)


def test_filter():
    prm = km.Params()
    c = np.zeros(km.BINS, dtype=np.int64)
    c[10] = 80
    y = km.filter_y(c, prm)
    # y(i) = (c(i-1) + 3 c(i) + 3 c(i+1) + c(i+2)) >> 3
    assert y[8] == 10 and y[9] == 30 and y[10] == 30 and y[11] == 10 and y[12] == 0
    # bin 0 sees c(-1) = 0, bin 2047 sees c(2048) = c(2049) = 0
    c[:] = 8
    y = km.filter_y(c, prm)
    assert y[0] == 7 and y[1] == 8 and y[2046] == 7 and y[2047] == 4
    # saturation at 2^24 - 1
    c[:] = km.C_MAX
    y = km.filter_y(c, km.Params(taps=(255, 255, 255, 255), shift=0))
    assert y[100] == km.Y_MAX


def triangle_pixel(prm, peak_bin, heights, floor_level):
    """Corrected counts c with a flat floor and a hand-built y around peak_bin."""
    c = np.full(km.BINS, floor_level, dtype=np.int64)
    for offset, value in heights.items():
        c[peak_bin + offset] = value
    return c


def test_measurements_by_hand():
    prm = km.Params(taps=(0, 1, 0, 0), shift=0, base_half=32)  # y = c
    y = np.zeros(km.BINS, dtype=np.int64)
    y[500:507] = [10, 40, 100, 160, 90, 30, 10]
    y[460] = 200  # a higher value 43 bins to the left is outside the window
    # i = 503, window 471..535: no higher value, side minima 0 (left) and 0 (right)
    cand = km.measure(y, 503, 0, 16, prm)
    assert cand is not None
    assert cand.baseline == 0 and cand.prominence == 160
    # H = 80: left, largest j with y(j) <= 80 is 501 (40): lw = 2;
    # right, smallest j with y(j) <= 80 is 505 (30): rw = 2
    assert cand.rise == 2 and cand.width == 3
    # area = y(502) + y(503) + y(504) - 3 * 0 = 350
    assert cand.area == 350
    # 16 * 350 = 5600 <= 160 * 0x50 = 12800, width 3 <= 6, bin 503 > 333: hard
    assert cand.cls == km.CLASS_HARD
    # protected: 16 * (160 - 0) = 2560 > 0xC0 * 16 = 3072 fails, with KEEP_K 5.0 it holds
    assert cand.protected == 0
    assert km.measure(y, 503, 0, 16, replace(prm, keep_k=0x50)).protected == 1
    # d = (90 - 100) * 256 / (2 * (320 - 190)) = -2560 / 260 -> -9
    assert cand.frac == -9
    # baseline: a higher value at 470 (within 33 on the left) limits the left side
    y2 = y.copy()
    y2[470] = 200
    y2[471:500] = 50
    cand2 = km.measure(y2, 503, 0, 16, prm)
    # left side minima over 471..502 is 10, right over 504..535 is 0: b = 10
    assert cand2.baseline == 10 and cand2.prominence == 150
    # H = 85: lw: y(502)=100 > 85, y(501)=40 <= 85 -> 2
    assert cand2.rise == 2
    assert cand2.area == 350 - 3 * 10
    # BASE_HALF = 8 takes the side minima over 495..502 and 504..511 only: on a pedestal of 50
    # from 480 to 530 the baseline is 50, not 0
    y3 = y.copy()
    y3[480:530] = 50
    y3[500:507] = [60, 80, 100, 160, 90, 70, 60]
    cand3 = km.measure(y3, 503, 0, 16, replace(prm, base_half=8))
    assert cand3.baseline == 50 and cand3.prominence == 110
    assert km.measure(y3, 503, 0, 16, prm).baseline == 0


def test_candidate_order_and_prominence():
    prm = km.Params(taps=(0, 1, 0, 0), shift=0, near_bin=0, base_half=32)
    h = np.zeros(km.BINS, dtype=np.int64)
    # PILEUP_EN = 0 so c = 16 h; y = c
    for centre, height in ((400, 50), (600, 80), (800, 50), (1000, 20)):
        h[centre - 1] = height // 2
        h[centre] = height
        h[centre + 1] = height // 2
    # a wide soft lump at 1500
    h[1480:1521] = 30
    h[1500] = 31
    res = km.process_pixel(h, 64, prm, 0)
    bins = [c.bin for c in res.candidates]
    # protected hard first by peak, equal peaks lower bin first, then the soft lump
    assert bins[:3] == [600, 400, 800], bins
    assert 1500 in bins
    soft = [c for c in res.candidates if c.bin == 1500][0]
    assert soft.cls == km.CLASS_SOFT and soft.protected == 0
    assert res.floor == 0 and res.noise == 16 and res.threshold == 64


def test_list_keeps_eight():
    prm = km.Params(taps=(0, 1, 0, 0), shift=0, near_bin=0)
    h = np.zeros(km.BINS, dtype=np.int64)
    for k in range(12):
        h[100 + 100 * k] = 10 + k
    res = km.process_pixel(h, 64, prm, 0)
    assert len(res.candidates) == 8
    assert [c.bin for c in res.candidates] == [100 + 100 * k for k in range(11, 3, -1)]


def make_cand(bin_, cls, protected=0, rng=None):
    return km.Candidate(bin=bin_, peak=100, prominence=50, baseline=0, width=3, rise=2,
                        area=100, cls=cls, protected=protected, frac=0,
                        range=rng if rng is not None else bin_ * 150, clamp=0)


def test_weather_fog_rain_and_slots():
    prm = km.Params(fog_k=3)
    pixels = [[] for _ in range(16)]
    # fog layer at 700 +-2 in pixels 0, 1, 2
    pixels[0] = [make_cand(700, km.CLASS_SOFT)]
    pixels[1] = [make_cand(702, km.CLASS_SOFT)]
    pixels[2] = [make_cand(698, km.CLASS_SOFT, protected=1)]
    # isolated soft in pixel 5, persistent soft in pixel 6
    pixels[5] = [make_cand(900, km.CLASS_SOFT), make_cand(1200, km.CLASS_HARD, 1)]
    pixels[6] = [make_cand(950, km.CLASS_SOFT)]
    prev = [[] for _ in range(16)]
    prev[6] = [951]
    out = km.weather(pixels, prev, True, prm, 1)
    assert out[0].suppressed == 1 and out[0].fog == 1 and out[0].echoes == []
    assert out[1].suppressed == 1
    assert out[2].suppressed == 0 and out[2].echoes[0].cls == km.CLASS_SOFT
    assert out[5].suppressed == 1 and out[5].rain == 1
    assert [e.cand.bin for e in out[5].echoes] == [1200]
    assert out[6].suppressed == 0 and out[6].echoes[0].cls == km.CLASS_SOFT
    # pixel 1 alone with fog_k = 3 at 702: pixels 0 (700), 1, 2 (698 is 4 away) -> 2 holders
    # so pixel 1 is no longer fog when pixel 0 is removed
    pixels[0] = []
    out = km.weather(pixels, prev, False, prm, 1)
    assert out[1].suppressed == 0 and out[1].echoes[0].cls == km.CLASS_UNCERTAIN
    # no previous frame: pixel 5's isolated soft is reported as uncertain
    assert out[5].suppressed == 0
    assert sorted(e.cls for e in out[5].echoes) == [km.CLASS_HARD, km.CLASS_UNCERTAIN]
    # minimal build suppresses every unprotected soft candidate
    out = km.weather(pixels, prev, True, prm, 0)
    assert out[6].suppressed == 1 and out[2].suppressed == 0
    # slots: five survivors, overflow, the first four in list order, then by range
    many = [make_cand(1000, km.CLASS_HARD, 1, rng=900), make_cand(500, km.CLASS_HARD, 1, rng=500),
            make_cand(800, km.CLASS_HARD, 0, rng=800), make_cand(300, km.CLASS_UNCERTAIN, 0,
                                                                 rng=300),
            make_cand(100, km.CLASS_UNCERTAIN, 0, rng=100)]
    out = km.weather([many] + [[] for _ in range(15)], prev, True, prm, 1)
    assert out[0].overflow == 1
    assert [e.cand.bin for e in out[0].echoes] == [300, 500, 800, 1000]


def test_beats():
    frame = km.Frame(seq=0, number=0x1234, open_edge=0, params=km.Params(), epoch=0)
    word = km.status_beat(frame, 5, {"ECHOES": 2, "AMBIENT": 0xABC, "DROPS": 7, "NO_PREV": 1})
    assert word == (0x1234 | 5 << 16 | 2 << 20 | 0xABC << 24 | 7 << 36 | 1 << 60)
    echo = km.Echo(make_cand(0x7FF, km.CLASS_SOFT, 1, rng=0xFFFFF), km.CLASS_SOFT)
    beat = km.echo_beat(echo)
    fields = km.unpack(km.ECHO_FIELDS, beat)
    assert fields["BIN"] == 0x7FF and fields["RANGE"] == 0xFFFFF and fields["CLASS"] == 3
    assert beat >> 63 == 1 and (beat >> 50) & 3 == 3


# Registers and replay

def test_register_writes():
    p = km.Params()
    p2, enable, ok = km.apply_write(p, 0, 0x040, 0x0010_0000 | 401)
    assert not ok and p2 == p
    p2, enable, ok = km.apply_write(p, 0, 0x040, 0x0010_0000 | 400)
    assert ok and p2.shots_per_frame == 400 and p2.listen_timeout == 16
    _, _, ok = km.apply_write(p, 0, 0x04C, 0x00110004)
    assert not ok
    _, _, ok = km.apply_write(p, 0, 0x068, 0x0000014D)
    assert not ok
    _, _, ok = km.apply_write(p, 0, 0x014, 1)
    assert not ok
    _, _, ok = km.apply_write(p, 0, 0x07C, 1)
    assert not ok
    p2, _, ok = km.apply_write(p, 0, 0x06C, 0x0010_8000)
    assert ok and p2.range_offset == 16 and p2.range_scale == 0x8000
    _, enable, ok = km.apply_write(p, 0, 0x003, 1)
    assert ok and enable == 1


def judge_accesses(lines):
    """Register reads and write responses of a scene judged alone; returns the mismatch lines."""
    path = write_scene(lines)
    try:
        scene = km.parse_scene(path)
    finally:
        os.unlink(path)
    out = []
    chk = kl_check.Checker(scene, out)
    segments = kl_check_regs.RegReplay(scene).run()
    infos = [(set(), {}) for _ in segments]
    kl_check_regs.check_registers(chk, scene, segments, infos, None, kl_check.segment_of)
    kl_check_regs.check_write_responses(chk, scene)
    return [line for line in out if line.startswith("MISMATCH")]


def test_access_responses():
    # accesses completing at the second edge out of reset and after it
    head = ["build 1 1 1", "seed 1", "test responses", "reset 0 9"]
    good = ["apb 11 008 ffffffff f 1",  # read-only
            "apb 13 040 02bc0000 f 1",  # SHOTS_PER_FRAME 0
            "apb 15 044 12345678 3 1",  # strobes 0x3
            "apb 17 040 00200010 f 0",
            "read 11 008 08001007 0",
            "read 19 0f0 00000000 1",
            "read 21 044 07ff0000 0",
            "read 23 040 00200010 0",
            "read 25 03c 00000000 1",
            "read 27 1f4 00000000 1",
            "end 100"]
    assert judge_accesses(head + good) == []

    # the responses of an access that started in reset, as a faulty register file gave them
    bad = ["apb 11 008 ffffffff f 0",
           "apb 13 040 02bc0000 f 0",
           "apb 15 044 12345678 3 0",
           "read 11 008 00000000 0",
           "read 19 0f0 00000000 0",
           "read 21 044 07ff0000 0",
           "end 100"]
    text = judge_accesses(head + bad)
    assert len(text) == 5, text
    assert sum("expected 1" in line for line in text) == 4, text
    assert any("BUILD reads 00000000" in line for line in text), text

    # a write with strobes 0x3 changes nothing, so its data is never read back
    text = judge_accesses(head + ["apb 15 044 12345678 3 1", "read 21 044 12345678 0", "end 100"])
    assert len(text) == 1 and "WINDOW reads 12345678, expected 07ff0000" in text[0], text


def even_parity(time):
    return bin(time).count("1") & 1


def event_line(edge, lane, bin_, sub=0, bad_parity=False):
    time = (bin_ << 3) | sub
    parity = even_parity(time) ^ int(bad_parity)
    return f"event {edge} {lane} {time} {parity}"


def write_scene(lines):
    handle = tempfile.NamedTemporaryFile("w", suffix=".scene", delete=False)
    handle.write("\n".join(lines) + "\n")
    handle.close()
    return handle.name


def test_replay_frames_and_drops():
    lines = ["build 1 1 1", "seed 1", "test replay", "reset 0 9"]
    # first edge out of reset is 10, INIT_DONE from 10 + 512 = 522
    lines.append("apb 12 040 00140003")  # SPF 3, LISTEN_TIMEOUT 20
    lines.append("apb 13 048 00000002")  # HOT_LIMIT 2
    lines.append("apb 14 000 00000001")  # ENABLE
    lines.append(event_line(100, 0, 50))  # window drop, pending for frame 0
    lines.append("strobe 400 7")  # before INIT_DONE: no frame
    lines.append(event_line(401, 1, 50))
    lines.append("strobe 600 10")  # opens frame 0
    lines.append(event_line(600, 2, 60))
    lines.append(event_line(601, 2, 60))
    lines.append(event_line(602, 2, 61, bad_parity=True))
    lines.append(event_line(603, 3, 70))
    lines.append(event_line(604, 3, 70))
    lines.append(event_line(605, 3, 70))  # third event with HOT_LIMIT 2: hot
    lines.append(event_line(606, 3, 71))  # masked
    lines.append("apb 607 044 07000000")  # RANGE_LIMIT 1792 for the next frame
    lines.append("strobe 610 12")  # skip of one: span 1 + 1 + 1 = 3
    lines.append(event_line(611, 4, 1900))  # in frame 0 range limit 2047
    lines.append("strobe 620 15")  # skip of two: span 5 >= 3 closes frame 0 (long)
    lines.append(event_line(620, 4, 1900))  # frame 1: above RANGE_LIMIT 1792
    lines.append("strobe 630 15")  # repeat
    lines.append("strobe 640 99")  # ID error, span 3
    lines.append(event_line(659, 5, 5))  # last edge of frame 1 (640 + 20 - 1)
    lines.append(event_line(660, 5, 5))  # closed: pending for frame 2
    lines.append("strobe 700 100")  # opens frame 2
    lines.append("apb 705 000 00000000")  # clear ENABLE: frame 2 short
    lines.append(event_line(705, 6, 6))  # still frame 2
    lines.append(event_line(706, 6, 6))  # closed
    lines.append("strobe 706 101")
    lines.append("end 2000")
    path = write_scene(lines)
    try:
        scene = km.parse_scene(path)
        segs = km.run_scene(scene)
    finally:
        os.unlink(path)
    assert len(segs) == 1
    frames = segs[0].frames
    assert [f.number for f in frames] == [0, 1, 2]
    f0, f1, f2 = frames
    assert f0.params.shots_per_frame == 3 and f0.params.range_limit == 2047
    assert f1.params.range_limit == 1792
    assert f0.span == 5 and f0.skip == 1 and f0.long == 1 and f0.repeat == 0
    assert f0.close_edge == 620
    assert [f0.drops(lane, False) for lane in range(8)] == [1, 1, 1, 2, 0, 0, 0, 0]
    assert f0.hot[3] == 1 and f0.hot[2] == 0
    h0 = f0.hist()
    assert h0[2, 60] == 2 and h0[3, 70] == 2 and h0[4, 1900] == 1 and h0.sum() == 5
    assert f1.span == 3 and f1.repeat == 1 and f1.id_error == 1 and f1.long == 0
    assert f1.close_edge == 660 and f1.drops(4, False) == 1 and f1.hist()[5, 5] == 1
    assert f2.short == 1 and f2.close_edge == 706 and f2.span == 1
    assert f2.drops(5, False) == 1 and f2.hist()[6, 6] == 1 and f2.hist().sum() == 1
    # dropped frame: every passed event is an overrun drop
    assert f0.drops(2, True) == 3
    # frame 2 follows frame 1 with ENABLE held; frame 1 follows frame 0
    results = km.process_segment(segs[0], scene, dropped={1})
    assert [r.dropped for r in results] == [False, True, False]
    assert results[2].has_prev is False
    st = km.unpack(km.STATUS_FIELDS, results[1].records[3][0])
    assert st["OVERRUN"] == 1 and st["DROPS"] == 0 and st["REPEAT"] == 0
    st = km.unpack(km.STATUS_FIELDS, results[0].records[3][0])
    assert st["HOT"] == 1 and st["DROPS"] == 2 and st["LONG"] == 1 and st["SKIP"] == 1
    assert st["NO_PREV"] == 1
    results = km.process_segment(segs[0], scene)
    assert results[1].has_prev and results[2].has_prev


def test_timeout_and_reopen_same_edge():
    lines = ["reset 0 0", "apb 1 040 000A0001", "apb 2 000 00000001",
             "strobe 600 1",  # frame 0, span 1 = SPF, closes at 610
             event_line(609, 0, 9), event_line(610, 0, 10),
             "strobe 610 2",  # opens frame 1 at the timeout edge
             "strobe 615 3",  # closes frame 1 (span 1), opens frame 2
             event_line(615, 1, 15), "end 700"]
    path = write_scene(lines)
    try:
        scene = km.parse_scene(path)
        frames = km.run_scene(scene)[0].frames
    finally:
        os.unlink(path)
    assert [f.close_edge for f in frames] == [610, 615, 625]
    assert frames[0].hist()[0, 9] == 1 and frames[1].hist()[0, 10] == 1
    assert frames[2].hist()[1, 15] == 1


def test_reset_segments():
    lines = ["reset 0 0", "apb 1 000 00000001", "strobe 600 1", "reset 700 702",
             "strobe 800 2", "strobe 1300 3", "end 1400"]
    path = write_scene(lines)
    try:
        segs = km.run_scene(km.parse_scene(path))
    finally:
        os.unlink(path)
    assert len(segs) == 2
    assert segs[0].cut_by_reset and segs[0].open_frame is not None
    # after the second reset ENABLE is 0 again, nothing opens
    assert segs[1].frames == [] and segs[1].init_edge == 702 + 513


# Plant-like scene through the model and the checker

def plant_scene(seed, frames=3, shots=64, target_bin=900):
    """One first photon per lane and shot at most, as a single SPAD would see it."""
    rng = random.Random(seed)
    lines = ["build 1 1 1", f"seed {seed}", "test plant", "reset 0 4",
             f"apb 6 040 {(64 << 16) | shots:08x}",  # SPF, LISTEN_TIMEOUT 64
             "apb 7 070 00000103",  # snapshot of pixel 3
             "apb 8 000 00000001"]
    edge = 600
    for shot in range(frames * shots + 1):
        lines.append(f"strobe {edge} {shot % 256}")
        for lane in range(16):
            arrivals = []
            if rng.random() < 0.2:
                arrivals.append(rng.randrange(0, 2048))
            if rng.random() < 0.5:
                arrivals.append(target_bin + 7 * lane + rng.choice((-1, 0, 0, 0, 1)))
            if arrivals:
                time = (min(arrivals) << 3) | rng.randrange(8)
                lines.append(f"event {edge + 1 + lane} {lane} {time} {even_parity(time)}")
        edge += 70
    lines.append(f"end {edge + 3000}")
    return lines


def model_outputs(scene, dropped=frozenset(), late=False):
    """Monitor files as a design would write them; late holds every record back."""
    rec, hist, snap = [], [], []
    all_results = []
    for seg in km.run_scene(scene):
        results = km.process_segment(seg, scene, dropped)
        all_results += results
        edge = 0
        if late and results:
            edge = max(r.frame.close_edge for r in results) + 100
        for result in results:
            frame = result.frame
            edge = max(edge, frame.close_edge + 100)
            for beats in result.records:
                for k, beat in enumerate(beats):
                    edge += 1
                    rec.append(f"rec {edge} {beat:016x} {int(k == 4)}")
            if result.dropped:
                continue
            h = frame.hist()
            for lane in range(16):
                for word, data in enumerate(km.hist_words(h[lane])):
                    hist.append(f"hist {frame.close_edge + 50} {lane & 1} {lane} 0 {word} "
                                f"{data:012x}")
            if frame.params.snap_enable:
                pixel = frame.params.snap_pixel
                snap.append(f"snap {edge} {(pixel << 16) | frame.number:016x} 0")
                for word in range(km.WORDS):
                    data = 0
                    for k in range(4):
                        data |= int(h[pixel, 4 * word + k]) << (16 * k)
                    snap.append(f"snap {edge} {data:016x} {int(word == km.WORDS - 1)}")
    return all_results, rec, hist, snap


def test_checker_across_reset():
    first = plant_scene(11, frames=2)[:-1]
    second = plant_scene(12, frames=2)[4:-1]
    shift = 20000
    moved = []
    for line in second:
        parts = line.split()
        parts[1] = str(int(parts[1]) + shift)
        moved.append(" ".join(parts))
    lines = first + [f"reset {shift} {shift + 3}"] + moved + [f"end {shift + 20000}"]
    path = write_scene(lines)
    try:
        scene = km.parse_scene(path)
        segs = km.run_scene(scene)
        assert len(segs) == 2 and segs[0].cut_by_reset
        assert [f.number for f in segs[1].frames] == [0, 1, 2]
        results, rec, hist, _ = model_outputs(scene)
        assert len(results) == 4
        status, text = run_checker(path, rec, hist)
        assert status == 0 and "4 passed, 0 failed" in text, text
        # the frame cut by the reset is not expected; frame 1 of segment 0 missing is an error
        status, text = run_checker(path, rec[80:], hist)
        assert status == 1
    finally:
        os.unlink(path)


def run_checker(scene_path, rec, hist=None, snap=None, extra=()):
    files = []

    def put(lines):
        path = write_scene(lines)
        files.append(path)
        return path

    argv = ["--scene", scene_path, "--records", put(rec)]
    if hist is not None:
        argv += ["--hist", put(hist)]
    if snap is not None:
        argv += ["--snap", put(snap)]
    argv += list(extra)
    buffer = io.StringIO()
    try:
        with redirect_stdout(buffer):
            status = kl_check.main(argv)
    finally:
        for path in files:
            os.unlink(path)
    return status, buffer.getvalue()


def test_plant_scene_end_to_end():
    path = write_scene(plant_scene(5))
    try:
        scene = km.parse_scene(path)
        results, rec, hist, snap = model_outputs(scene)
        assert len(results) == 3
        # every pixel sees its return near 900 + 7 * lane
        for result in results:
            for lane in range(16):
                bins = [c.bin for c in result.pixels[lane].candidates]
                assert any(abs(b - (900 + 7 * lane)) <= 2 for b in bins), (lane, bins)
                first = result.pixel_records[lane].echoes[0]
                assert first.cls == km.CLASS_HARD
        assert [r.has_prev for r in results] == [False, True, True]
        # float ranging of the first echo agrees to a fraction of a bin
        frame = results[0].frame
        echo = results[0].pixel_records[0].echoes[0].cand
        ranging = kl_float.FloatRanging(frame.hist()[0], frame.span, frame.params, 1)
        error, is_peak = ranging.error_bins(echo.bin, echo.range)
        assert is_peak and abs(error) < 0.1, error

        status, text = run_checker(path, rec, hist, snap)
        assert status == 0, text
        assert text.strip().endswith("3 passed, 0 failed")
        assert "RMS" in text

        # one wrong echo field fails its frame
        bad = list(rec)
        parts = bad[5 * 16 + 1].split()
        parts[2] = f"{int(parts[2], 16) ^ (1 << 3):016x}"
        bad[5 * 16 + 1] = " ".join(parts)
        status, text = run_checker(path, bad, hist, snap)
        assert status == 1 and "frame 1 pixel 0 echo0.RANGE" in text, text
        assert text.strip().endswith("2 passed, 1 failed")

        # a missing record fails
        status, text = run_checker(path, rec[:-5])
        assert status == 1

        # a wrong histogram word fails
        bad_hist = list(hist)
        parts = bad_hist[100].split()
        parts[6] = f"{int(parts[6], 16) ^ 1:012x}"
        bad_hist[100] = " ".join(parts)
        status, text = run_checker(path, rec, bad_hist)
        assert status == 1 and "hist word" in text

        # a snapshot skip flag that should not be there fails
        bad_snap = list(snap)
        parts = bad_snap[0].split()
        parts[2] = f"{int(parts[2], 16) | (1 << 63):016x}"
        bad_snap[0] = " ".join(parts)
        status, text = run_checker(path, rec, None, bad_snap)
        assert status == 1 and "skip flag" in text

        # an empty record file fails
        status, text = run_checker(path, [])
        assert status == 1 and text.strip().endswith("0 passed, 1 failed")
    finally:
        os.unlink(path)


def test_latency_less_held():
    lines = plant_scene(6, frames=1)
    path = write_scene(lines)
    try:
        scene = km.parse_scene(path)
        results, rec, _, _ = model_outputs(scene)
        frame = results[-1].frame
        last_beat = int(rec[-1].split()[1])
        latency = last_beat - frame.last_strobe
        limit = ["--latency-limit", str(latency - 10)]
        status, text = run_checker(path, rec, extra=limit)
        assert status == 1 and f"latency {latency} above" in text, text

        # held edges between the last shot and the last record count off, others do not
        def with_held(spans):
            held = [f"held {first} {last}" for first, last in spans]
            return write_scene(lines[:-1] + held + lines[-1:])

        for spans, passes in (([(frame.last_strobe + 1, frame.last_strobe + 10)], True),
                              ([(frame.last_strobe - 20, frame.last_strobe + 9)], False),
                              ([(last_beat - 5, last_beat + 30)], False),
                              ([(frame.last_strobe + 5, frame.last_strobe + 9),
                                (last_beat - 6, last_beat - 1)], True)):
            held_path = with_held(spans)
            try:
                status, text = run_checker(held_path, rec, extra=limit)
            finally:
                os.unlink(held_path)
            assert (status == 0) == passes, (spans, text)
            assert "latency less held cycles max" in text, text
    finally:
        os.unlink(path)


def test_checker_dropped_run():
    # frames 2 and 3 dropped: the run's drops may be split between its frames
    path = write_scene(plant_scene(9, frames=5, shots=8))
    try:
        scene = km.parse_scene(path)
        results, rec, hist, _ = model_outputs(scene, dropped={2, 3}, late=True)
        assert [r.dropped for r in results] == [False, False, True, True, False]
        seg = km.run_scene(scene)[0]
        expected = [seg.frames[2].drops(lane, True) + seg.frames[3].drops(lane, True)
                    for lane in range(16)]
        assert sum(expected) > 0
        # move all of frame 2's drops into frame 3's records
        moved = list(rec)
        for lane in range(16):
            i2 = (2 * 16 + lane) * 5
            i3 = (3 * 16 + lane) * 5
            p2 = moved[i2].split()
            p3 = moved[i3].split()
            w2 = int(p2[2], 16)
            w3 = int(p3[2], 16)
            w2 &= ~(0xFFF << 36)
            w3 = (w3 & ~(0xFFF << 36)) | (expected[lane] << 36)
            p2[2] = f"{w2:016x}"
            p3[2] = f"{w3:016x}"
            moved[i2] = " ".join(p2)
            moved[i3] = " ".join(p3)
        status, text = run_checker(path, moved, hist)
        assert status == 0, text
        # with the records of frames 0 and 1 out early, both banks were free
        _, early, _, _ = model_outputs(scene, dropped={2, 3})
        status, text = run_checker(path, early)
        assert status == 1 and "frame 2 OVERRUN" in text, text
        # the frame after the run has no previous frame
        assert results[4].has_prev is False
        # a wrong sum fails
        p3 = moved[(3 * 16 + 1) * 5].split()
        p3[2] = f"{int(p3[2], 16) + (1 << 36):016x}"
        moved[(3 * 16 + 1) * 5] = " ".join(p3)
        status, text = run_checker(path, moved, hist)
        assert status == 1 and "run DROPS sum" in text
    finally:
        os.unlink(path)


def test_minimal_build():
    lines = plant_scene(3, frames=2)
    lines[0] = "build 0 0 0"
    path = write_scene(lines)
    try:
        scene = km.parse_scene(path)
        results, rec, hist, snap = model_outputs(scene)
        assert snap == []
        for result in results:
            assert result.frame.params.snap_enable == 0
            for lane in range(16):
                st = km.unpack(km.STATUS_FIELDS, result.records[lane][0])
                assert st["PILEUP"] == 0
                # c = 16 h without correction
                assert (result.pixels[lane].c == 16 * result.frame.hist()[lane]).all()
        status, text = run_checker(path, rec, hist)
        assert status == 0, text
        # a snapshot from a build without the port fails
        status, text = run_checker(path, rec, hist, ["snap 10 0000000000000000 1"])
        assert status == 1
    finally:
        os.unlink(path)


def test_overrun_bounds():
    frames = [km.Frame(seq=k, number=k, open_edge=1000 * k, params=km.Params(), epoch=0)
              for k in range(4)]
    records = {0: [(2500, None)] * 16, 1: [(2600, None)] * 16}
    # frame 2 opens at 2000 while frames 0 and 1 still have records to write: may drop
    chk = kl_check.Checker(None, [])
    kl_check.check_overrun(chk, 0, frames, {2}, records, {})
    assert not chk.failed
    # frame 3 opens at 3000, after both banks were freed: must not drop
    chk = kl_check.Checker(None, [])
    kl_check.check_overrun(chk, 0, frames, {2, 3},
                           {**records, 2: [(2700, None)] * 16, 3: [(3100, None)] * 16}, {})
    assert chk.failed == {("frame", 0, 3)}
    # frame 2 kept a bank although frames 0 and 1 were both still read at 2000
    chk = kl_check.Checker(None, [])
    kl_check.check_overrun(chk, 0, frames, set(), {**records, 2: [(2800, None)] * 16},
                           {0: 2100, 1: 2200})
    assert ("frame", 0, 2) in chk.failed
    # a frame without records, cut off by a reset, is not judged
    chk = kl_check.Checker(None, [])
    kl_check.check_overrun(chk, 0, frames, {2, 3}, {**records, 2: [(2700, None)] * 16}, {})
    assert not chk.failed


# Run limit: strobes held back behind a full run

def one_shot_scene(strobes, events=(), timeout=10):
    lines = ["build 1 1 1", "seed 1", "test run", "reset 0 4",
             f"apb 6 040 {timeout << 16 | 1:08x}", "apb 7 000 00000001"]
    lines += [f"strobe {edge} {shot_id}" for edge, shot_id in strobes]
    lines += [event_line(edge, lane, bin_) for edge, lane, bin_ in events]
    lines.append(f"end {max(edge for edge, _ in strobes) + 3000}")
    return lines


def test_run_limit_replay():
    strobes = [(600, 0), (605, 1), (610, 2), (615, 3), (620, 4),
               (625, 5),  # closes frame 4, held
               (630, 5),  # repeat, held
               (635, 50),  # ID error, held
               (640, 51), (645, 52)]
    events = [(624, 3, 30),  # frame 4, dropped: an overrun drop
              (625, 1, 10), (627, 1, 10),  # from the held strobe on: window drops for frame 5
              (640, 2, 20)]  # frame 5
    path = write_scene(one_shot_scene(strobes, events))
    asked = []

    def bank_free(segment, edge, seq):
        asked.append((segment, edge, seq))
        return edge >= 640

    try:
        scene = km.parse_scene(path)
        seg = kl_check_regs.RegReplay(scene, [{2, 3, 4}], bank_free, run_max=3).run()[0]
        plain = km.Replay(scene).run()[0]
        short = km.Replay(scene, [{2, 3}], bank_free, run_max=3).run()[0]
    finally:
        os.unlink(path)
    frames = seg.frames
    assert [f.number for f in frames] == [0, 1, 2, 3, 4, 5, 6]
    assert seg.held == [625, 630, 635]
    assert asked == [(0, 625, 5), (0, 630, 5), (0, 635, 5), (0, 640, 5)]
    assert frames[4].close_edge == 625 and frames[4].drops(3, True) == 1
    f5 = frames[5]
    assert f5.open_edge == 640 and f5.repeat == 0 and f5.id_error == 0
    assert f5.drops(1, False) == 2 and f5.hist()[2, 20] == 1
    assert frames[6].open_edge == 645
    assert seg.log["dup"] == [] and seg.log["id_error"] == [] and seg.log["shot_flag"] == []
    # without the dropped frames, or with a run short of the limit, every strobe opens a frame
    assert len(plain.frames) == 10 and plain.held == []
    assert len(short.frames) == 10 and short.held == []


def test_run_limit_full_size():
    first = 600
    strobes = [(first + k, k % 256) for k in range(2 + km.RUN_MAX)]
    last = strobes[-1][0]
    strobes += [(last + 10, 1), (last + 11, 2), (last + 12, 3), (last + 500, 4)]
    path = write_scene(one_shot_scene(strobes, timeout=1))
    try:
        scene = km.parse_scene(path)
        dropped = set(range(2, 2 + km.RUN_MAX))
        seg = km.Replay(scene, [dropped], lambda _, edge, __: edge > last + 100).run()[0]
    finally:
        os.unlink(path)
    assert seg.held == [last + 10, last + 11, last + 12]
    assert len(seg.frames) == 3 + km.RUN_MAX
    after = seg.frames[-1]
    assert after.open_edge == last + 500 and after.number == (2 + km.RUN_MAX) % km.FRAME_MOD


def test_match_groups_wrap():
    frames = [km.Frame(seq=k, number=(65534 + k) % km.FRAME_MOD, open_edge=k, params=km.Params(),
                       epoch=0) for k in range(5)]
    frames += [km.Frame(seq=5 + k, number=k, open_edge=5 + k, params=km.Params(), epoch=0)
               for k in range(3)]
    groups = [(n, []) for n in (65534, 65535, 0, 1, 2, 0, 1, 2)]
    assert [f.seq for f in kl_check.match_groups(frames, groups)] == [0, 1, 2, 3, 4, 5, 6, 7]
    # a repeated group maps back to the frame already reported
    groups = [(n, []) for n in (65534, 65535, 65535, 0)]
    assert [f.seq for f in kl_check.match_groups(frames, groups)] == [0, 1, 1, 2]
    assert kl_check.match_groups(frames, [(7, [])]) == [None]


def held_outputs(scene, dropped, release, reads, free_from=5000, run_max=None):
    """Monitor files of a run with the record sink stalled until release and a bank FREE from
    edge free_from on.

    reads maps a bank frame's sequence number to the edge and bank of its reads."""
    seg = km.Replay(scene, [dropped], lambda _, edge, __: edge >= free_from, run_max).run()[0]
    rec, hist = [], []
    edge = release
    for result in km.process_segment(seg, scene, dropped):
        frame = result.frame
        edge = max(edge, frame.close_edge + 100)
        for beats in result.records:
            for k, beat in enumerate(beats):
                edge += 1
                rec.append(f"rec {edge} {beat:016x} {int(k == 4)}")
        if not result.dropped:
            read_edge, bank = reads[frame.seq]
            h = frame.hist()
            for lane in range(16):
                for word, data in enumerate(km.hist_words(h[lane])):
                    hist.append(f"hist {read_edge} {lane & 1} {lane} {bank} {word} {data:012x}")
    hist.sort(key=lambda line: int(line.split()[1]))
    return seg, rec, hist


def test_checker_held_strobes():
    # frames 0 and 2 in bank 0, frame 1 in bank 1 stuck in the formatter, run 3 to 5, two
    # strobes held, frame 6 once frame 1 has left
    strobes = [(600, 0), (605, 1), (2000, 2), (2005, 3), (2010, 4), (2015, 5),
               (2020, 6), (2025, 7), (5000, 8)]
    events = [(600, 0, 100), (2012, 1, 200), (2020, 2, 300), (2026, 2, 300), (5000, 3, 400)]
    path = write_scene(one_shot_scene(strobes, events))
    saved = km.RUN_MAX
    km.RUN_MAX = 3
    try:
        scene = km.parse_scene(path)
        dropped = {3, 4, 5}

        # released at 3000: frame 1's last beat leaves at 3160, before the strobe at 5000
        reads = {0: (700, 0), 1: (1000, 1), 2: (3200, 0), 6: (5200, 1)}
        seg, rec, hist = held_outputs(scene, dropped, 3000, reads)
        assert seg.held == [2020, 2025] and seg.frames[-1].number == 6
        status, text = run_checker(path, rec, hist)
        assert status == 0, text
        assert "2 strobe(s) held back" in text and "7 passed, 0 failed" in text, text

        # the design held no strobe: a run of five
        seg, rec, hist = held_outputs(scene, {3, 4, 5, 6, 7}, 3000,
                                      {0: (700, 0), 1: (1000, 1), 2: (3200, 0), 8: (5200, 1)},
                                      run_max=10)
        assert seg.held == []
        status, text = run_checker(path, rec, hist)
        assert status == 1 and "run length" in text, text

        # released at 4990: frame 1 cannot have left its bank by 5000, yet frame 6 opened there
        seg, rec, hist = held_outputs(scene, dropped, 4990, reads)
        status, text = run_checker(path, rec, hist)
        assert status == 1 and "never closed" in text, text

        # released at 4950: the formatter may or may not have popped frame 1 by 5000
        seg, rec, hist = held_outputs(scene, dropped, 4950, reads)
        status, text = run_checker(path, rec, hist)
        assert status == 1 and "cannot tell" in text, text

        # no bank reads: the banks of frames 0 to 2 are unknown
        status, text = run_checker(path, rec)
        assert status == 1 and "unknown" in text, text
    finally:
        km.RUN_MAX = saved
        os.unlink(path)


def main():
    tests = [(name, obj) for name, obj in sorted(globals().items())
             if name.startswith("test_") and callable(obj)]
    failed = 0
    for name, test in tests:
        try:
            test()
            print(f"PASS {name}")
        except Exception as err:  # noqa: BLE001
            failed += 1
            print(f"FAIL {name}: {type(err).__name__}: {err}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
