#!/usr/bin/env python3
"""Vectors for the Coates pipeline testbench, from the pass 1 formulas of the interface specification.

Each line of OUTDIR/vectors.txt holds, in hex: h, S, N, PILEUP_DMIN, then c, the gain code g and the
cut-off flag with pile-up correction, and c without it (where g is 4 and nothing is cut off). The last
field is -N ln(1 - h/D) in sixteenths of a count, in decimal, or 0 where c is not computed.
"""

import argparse
import math
import random
import sys
from collections import Counter
from decimal import ROUND_FLOOR, Decimal, localcontext
from pathlib import Path

CNT_MAX = (1 << 12) - 1
S_MAX = (1 << 23) - 1
N_MAX = (1 << 16) - 1
N_REAL_MAX = 4095 * 16
C_MAX = (1 << 20) - 1
R_MAX = (1 << 24) - 1
R_HALF = 1 << 23
GAIN_MAX = 255
LOG_HALF = 11629080
LOG_BOUND = 0.01
C_SLACK = 1.0


def make_seed():
    return [(2**24 // (129 + 2 * s) + 1) >> 1 for s in range(64)]


def make_log():
    """-ln((64 + k) / 128) in UQ0.24, rounded to nearest with ties up, k = 0 to 64."""
    table = []
    with localcontext() as ctx:
        ctx.prec = 40
        for k in range(65):
            exact = -(Decimal(64 + k) / 128).ln() * (1 << 24)
            table.append(int((exact + Decimal("0.5")).to_integral_value(rounding=ROUND_FLOOR)))
    assert table[0] == LOG_HALF and table[64] == 0, (table[0], table[64])
    return table


SEED = make_seed()
LM = make_log()


class Coverage:
    def __init__(self):
        self.kinds = Counter()
        self.seed_index = set()
        self.log_index = set()
        self.log2 = set()
        self.shifts = set()
        self.from_difference = 0
        self.ratio_edges = set()
        self.fraction_ends = set()
        self.ratio_clamped = 0
        self.value_clamped = 0
        self.gains = set()
        self.gain_clamped = 0
        self.gain_ties = 0


def reciprocal(d):
    """Return (p, X1), the reciprocal of 1 <= D < 2^16."""
    p = d.bit_length() - 1
    m = (d << 16) >> p
    assert (1 << 16) <= m < (1 << 17)
    s_index = (m >> 10) & 63
    x0 = SEED[s_index]
    e = (1 << 17) - ((m * x0) >> 16)
    return p, (x0 * e) >> 16, s_index


def gain_code(n, d, cov=None):
    # D = 0 before the cut-off needs h = 0, PILEUP_DMIN = 0 and, in a pixel, N = 0, where N X1 = 0
    # and the rounding term alone shifts out to 0 for any reciprocal
    if d == 0:
        assert n == 0
        return 0
    p, x1, _ = reciprocal(d)
    total = n * x1 + (1 << (p + 13))
    g = total >> (p + 14)
    if cov:
        cov.gain_ties += int(total & ((1 << (p + 14)) - 1) == 0)
    if g > GAIN_MAX:
        g = GAIN_MAX
        if cov:
            cov.gain_clamped += 1
    return g


def coates_log(h, d, p, x1, cov=None):
    """L = -ln(1 - h/D) in UQ5.24, with p and X1 of D."""
    r = ((h * x1) << 8) >> p
    if r > R_MAX:
        r = R_MAX
        if cov:
            cov.ratio_clamped += 1
    if r < R_HALF:
        v = (1 << 24) - r
    else:
        v = min((((d - h) * x1) << 8) >> p, R_MAX)
    assert v >= 1, (h, d)

    # Normalize V to 2^23 <= M < 2^24
    shift = 0
    mant = v
    while mant < (1 << 23):
        mant <<= 1
        shift += 1
    k = (mant >> 17) - 64
    f = mant - ((64 + k) << 17)
    value = shift * LOG_HALF + LM[k] - (((LM[k] - LM[k + 1]) * f) >> 17)
    if cov:
        cov.log_index.add(k)
        cov.shifts.add(shift)
        cov.from_difference += int(r >= R_HALF)
        if r in (R_HALF - 1, R_HALF):
            cov.ratio_edges.add(r)
        if f in (0, (1 << 17) - 1):
            cov.fraction_ends.add(f)
    return value


def correct(h, s, n, dmin, cov=None):
    """Return (c, g, cutoff) with pile-up correction."""
    d = n - s
    if d < dmin or (h > 0 and d <= h):
        kind = "cutoff_low" if d < dmin else "cutoff_full"
        result = (0, GAIN_MAX, 1)
    elif h == 0:
        kind = "empty"
        result = (0, gain_code(n, d, cov), 0)
    else:
        kind = "compute"
        p, x1, s_index = reciprocal(d)
        log_value = coates_log(h, d, p, x1, cov)
        c = (n * log_value) >> 20
        if c > C_MAX:
            c = C_MAX
            if cov:
                cov.value_clamped += 1
        if cov:
            cov.seed_index.add(s_index)
            cov.log2.add(p)
        result = (c, gain_code(n, d, cov), 0)
    if cov:
        cov.kinds[kind] += 1
        cov.gains.add(result[1])
    return result


def gain_ties():
    """(N, D) pairs where N X1 + 2^(p+13) is a multiple of 2^(p+14), so the rounding is exact."""
    pairs = []
    for d in list(range(1, 300)) + [1000, 4097, 30000, 65535]:
        p, x1, _ = reciprocal(d)
        modulus = 1 << (p + 14)
        if x1 % 2 == 0:
            continue
        n = ((modulus >> 1) * pow(x1, -1, modulus)) % modulus
        while n < d:
            n += modulus
        if n <= N_MAX:
            pairs.append((n, d))
    return pairs


def vectors(rng, random_count):
    out = []

    def add(h, s, n, dmin):
        assert 0 <= h <= CNT_MAX and 0 <= s <= S_MAX and 0 <= n <= N_MAX and 0 <= dmin <= 0xFFFF
        out.append((h, s, n, dmin))

    # h = 0 across D, including D at and below the cut-off limit
    for d in (-5, -1, 0, 1, 2, 7, 8, 9, 100, 4096, 65535):
        for dmin in (0, 8):
            n = N_MAX if d >= 0 else 100
            if d != 0 or dmin != 0:
                add(0, n - d, n, dmin)
    # N = 0, the only way to reach D = 0 without a cut-off
    for h in (0, 1):
        for dmin in (0, 1):
            add(h, 0, 0, dmin)

    # D <= h cuts off at D = h, D = 1 and D = 0, and D = h + 1 does not
    for h in (1, 2, 3, 100, 4094, 4095):
        for d in (h, h // 2, 1, 0, h + 1):
            add(h, 60000 - d, 60000, 0)
        add(h, 60000 - h, 60000, min(h, 8))

    # Gain codes: every D up to 600 and a spread above with h = 0, small N/D, N/D near 63.875
    # where the code saturates, and exact rounding ties
    for d in list(range(1, 601)) + list(range(601, N_MAX + 1, 97)):
        add(0, N_MAX - d, N_MAX, 0)
        add(0, 0, d, rng.choice((0, 1)))
        if d < N_MAX // 2:
            add(0, N_MAX // 2 - d, N_MAX // 2, 0)
    for d in range(1, 1027):
        for n in (d * 64 - d // 8 - 1, d * 64 - d // 8, d * 64 - d // 8 + 1, d * 64 + 1):
            if d <= n <= N_MAX:
                add(0, n - d, n, 0)
                if d > 1:
                    add(1, n - d, n, 0)
    for n, d in gain_ties():
        add(0, n - d, n, 0)
        if d > 1:
            add(min(d - 1, CNT_MAX), n - d, n, 0)

    # D < 0 and D < PILEUP_DMIN: cut off, h at both ends
    for h in (0, 1, 4095):
        for d, dmin in ((-1, 0), (-8388607 + 65520, 0), (7, 8), (0, 1), (65519, 65535), (100, 0xFFFF)):
            n = 65520
            add(h, n - d, n, dmin)
    # D just at the limit is not cut off
    for h in (1, 5, 6):
        add(h, 1000 - 6, 1000, 6)

    # Largest N and S
    for n in (N_MAX, N_REAL_MAX):
        for s in (0, 1, S_MAX, N_MAX - 1, n - CNT_MAX - 1):
            for h in (1, CNT_MAX, 2048):
                add(h, s, n, 8)
    add(CNT_MAX, 0, N_MAX, 0)
    add(CNT_MAX, N_MAX - CNT_MAX - 1, N_MAX, 0)

    # Every D from 2 up, with the largest h below D and a random one
    for d in range(2, N_MAX + 1):
        n = d if d > N_REAL_MAX else rng.randint(d, N_MAX)
        s = n - d
        h_top = min(d - 1, CNT_MAX)
        add(h_top, s, n, rng.choice((0, 1, 2)))
        add(rng.randint(1, h_top), s, n, 0)

    # Every h against a few D
    for d in (4097, 8191, 30000, 65535):
        for h in range(1, CNT_MAX + 1):
            add(h, N_MAX - d, N_MAX, 8)

    # h/D at one half, where V switches to D - h, with R on both sides of 2^23 and at it
    for d in range(2, 8192):
        for h in (d // 2, d // 2 + 1):
            if h < d and h <= CNT_MAX:
                n = rng.randint(d, N_MAX)
                add(h, n - d, n, 0)

    # Near the cut-off: every h in the last 1/64 of D (h = D - 1 at least) for every D that a
    # 12-bit h reaches there, at N = D and at a random larger N that keeps c below saturation,
    # and h = D - 1 at a random N and at the largest N, where c mostly saturates
    for d in range(2, 4161):
        for h in range(min(d - 1, d - d // 64), min(d, CNT_MAX + 1)):
            add(h, 0, d, rng.choice((0, min(d, 8))))
            unsaturated = int(C_MAX / (-16.0 * math.log1p(-h / d)))
            n = rng.randint(d, max(d, min(N_MAX, unsaturated)))
            add(h, n - d, n, rng.choice((0, 8)))
        if d <= CNT_MAX + 1:
            n = rng.randint(d, N_MAX)
            add(d - 1, n - d, n, 0)
            add(d - 1, N_MAX - d, N_MAX, 0)

    # Random: realistic spans, sums along a pixel, and raw 23-bit sums
    for _ in range(random_count):
        choice = rng.random()
        n = rng.randint(1, 4095) * rng.randint(1, 16)
        if choice < 0.4:
            s = rng.randint(0, n)
        elif choice < 0.8:
            s = max(0, n - rng.randint(0, 64))
        else:
            s = rng.randint(0, S_MAX)
        h = rng.choice((0, rng.randint(0, 15), rng.randint(0, CNT_MAX)))
        dmin = rng.choice((0, 8, rng.randint(0, 64), rng.randint(0, 0xFFFF)))
        if s == n and h == 0 and dmin == 0:
            # D = 0 with N > 0 is never reached before a cut-off
            dmin = 1
        add(h, s, n, dmin)

    return out


def float_correction(h, s, n):
    """-N ln(1 - h/D) in sixteenths of a count."""
    return -16.0 * n * math.log1p(-h / (n - s))


def within_bound(c, exact):
    """c against the float value: within 1% plus 1/16 count, or saturated where the bound allows."""
    if c == C_MAX:
        return exact * (1.0 + LOG_BOUND) + C_SLACK >= C_MAX
    return abs(c - exact) <= LOG_BOUND * exact + C_SLACK


def log_error(h, d):
    """Relative error of L against -ln(1 - h/D)."""
    p, x1, _ = reciprocal(d)
    exact = -math.log1p(-h / d)
    return abs(coates_log(h, d, p, x1) / float(1 << 24) - exact) / exact


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=20000)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cov = Coverage()
    args.outdir.mkdir(parents=True, exist_ok=True)
    lines = []
    outside = []
    worst = 0.0
    for h, s, n, dmin in vectors(rng, args.random):
        c, g, cutoff = correct(h, s, n, dmin, cov)
        plain = h * 16
        exact = 0.0
        if h > 0 and not cutoff:
            exact = float_correction(h, s, n)
            relative = log_error(h, n - s)
            if not within_bound(c, exact) or relative > LOG_BOUND:
                outside.append(f"h {h} S {s} N {n}: c {c}, float {exact:.3f}, "
                               f"log off by {100 * relative:.2f}%")
            if c < C_MAX:
                worst = max(worst, abs(c - exact) / (LOG_BOUND * exact + C_SLACK))
        lines.append(f"{h:03x} {s:06x} {n:04x} {dmin:04x} {c:05x} {g:02x} {cutoff:x} {plain:05x} "
                     f"{exact:.4f}\n")

    # The stated error bound, against floating point
    (args.outdir / "vectors.txt").unlink(missing_ok=True)
    if outside:
        for line in outside[:20]:
            print(f"outside the error bound: {line}", file=sys.stderr)
        sys.exit(f"{len(outside)} vectors outside the error bound")
    (args.outdir / "vectors.txt").write_text("".join(lines))

    # Coverage of the cases the testbench must see
    assert all(cov.kinds[k] > 0 for k in ("cutoff_low", "cutoff_full", "empty", "compute"))
    assert cov.seed_index == set(range(64))
    assert cov.log_index == set(range(64))
    assert cov.shifts == set(range(13)), sorted(cov.shifts)
    assert cov.from_difference > 0
    assert cov.ratio_edges == {R_HALF - 1, R_HALF}, cov.ratio_edges
    assert cov.fraction_ends == {0, (1 << 17) - 1}, cov.fraction_ends
    assert cov.log2 == set(range(1, 16))
    assert cov.value_clamped > 0
    # D <= N, so N/D is at least 1.0 (code 4), apart from N = 0
    reachable = {0} | set(range(4, GAIN_MAX + 1))
    assert cov.gains == reachable, sorted(reachable ^ cov.gains)
    assert cov.gain_clamped > 0 and cov.gain_ties > 0
    print(f"{len(lines)} vectors, kinds {dict(cov.kinds)}, value clamped {cov.value_clamped}, "
          f"ratio clamped {cov.ratio_clamped}, gain clamped {cov.gain_clamped}, "
          f"gain ties {cov.gain_ties}, log from D - h {cov.from_difference}, "
          f"largest error {worst:.3f} of the bound")


if __name__ == "__main__":
    main()
