#!/usr/bin/env python3
"""Cases for the echo finder testbench, with the expected candidate lists from the pass 2 formulas of
the interface specification.

Writes OUTDIR/cases.txt, all numbers in decimal:

  groups
  per group: name TAP0 TAP1 TAP2 TAP3 SHIFT PROM_K KEEP_K HARD_WIDTH SOFT_WIDTH HARD_RATIO
             SOFT_RATIO NEAR_BIN RANGE_SCALE RANGE_OFFSET BASE_HALF pixels
  per pixel: name pixel F Q T ambient pileup hold, then 2,048 values of c, 2,048 gain codes g,
             then the number of candidates and one line per candidate: bin frac range clamp peak
             intensity width rise class protected

hold is the number of cycles the testbench waits before it offers the pixel.
"""

import argparse
import math
import random
from pathlib import Path

BINS = 2048
HALF = 32
C_MAX = (1 << 20) - 1
Y_MAX = (1 << 24) - 1
RANGE_MAX = (1 << 20) - 1
CANDS = 8
GAIN_UNITY = 4
GAIN_MAX = 255

CLASS_HARD = 1
CLASS_UNCERTAIN = 2
CLASS_SOFT = 3
CLASS_RANK = {CLASS_HARD: 2, CLASS_UNCERTAIN: 1, CLASS_SOFT: 0}

DEFAULT = {
    "taps": [1, 3, 3, 1],
    "shift": 3,
    "thr_k": 0x40,
    "prom_k": 0x30,
    "keep_k": 0xC0,
    "min_height": 0x30,
    "noise_min": 0x10,
    "hard_width": 6,
    "soft_width": 12,
    "hard_ratio": 0x50,
    "soft_ratio": 0xA0,
    "near_bin": 333,
    "range_scale": 38373,
    "range_offset": -8,
    "base_half": 8,
}


def sqrt_gain(g):
    """round(8 sqrt(g)), ties up. 64 g is an integer, so sqrt(64 g) is never exactly k + 1/2."""
    k = math.isqrt(64 * g)
    return k + 1 if 64 * g > k * k + k else k


SQRT_GAIN = [sqrt_gain(g) for g in range(GAIN_MAX + 1)]
assert SQRT_GAIN[GAIN_UNITY] == 16 and SQRT_GAIN[GAIN_MAX] == 128


def scaled_noise(q, gain):
    return (q * SQRT_GAIN[gain]) >> 4


# Pass 1 noise term and threshold, to give each case a consistent F, Q and T
def noise_threshold(params, floor):
    q = math.isqrt(16 * max(floor, params["noise_min"]))
    t = floor + max((params["thr_k"] * q) >> 4, params["min_height"])
    return q, t


def filter_levels(c, params):
    taps = params["taps"]
    shift = params["shift"]

    def count(j):
        return c[j] if 0 <= j < BINS else 0

    y = []
    for i in range(BINS):
        acc = taps[0] * count(i - 1) + taps[1] * count(i) + taps[2] * count(i + 1)
        acc += taps[3] * count(i + 2)
        y.append(min(acc >> shift, Y_MAX))
    return y


def find_candidates(c, params, floor, q, t, gain=None, seen_gains=None, base_log=None):
    y = filter_levels(c, params)
    gain = [GAIN_UNITY] * BINS if gain is None else gain

    def level(j):
        return y[j] if 0 <= j < BINS else 0

    found = []
    for i in range(BINS):
        peak = y[i]
        if not (level(i - 1) < peak and peak >= level(i + 1) and peak >= t):
            continue

        # Nearest higher value on each side, then the side minima up to BASE_HALF bins away
        left = next((j for j in range(i - 1, i - HALF - 1, -1) if level(j) > peak), i - HALF - 1)
        right = next((j for j in range(i + 1, i + HALF + 1) if level(j) > peak), i + HALF + 1)
        reach = params["base_half"]
        min_left = min(level(j) for j in range(max(left, i - reach - 1) + 1, i))
        min_right = min(level(j) for j in range(i + 1, min(right, i + reach + 1)))
        base = max(min_left, min_right)
        prom = peak - base
        qg = scaled_noise(q, gain[i])
        if seen_gains is not None:
            seen_gains.add(gain[i])
        if 16 * prom < params["prom_k"] * qg:
            continue

        # Measurements at half prominence
        half = (peak + base) >> 1
        lw = next((i - j for j in range(i - 1, i - HALF - 1, -1) if level(j) <= half), HALF + 1)
        rw = next((j - i for j in range(i + 1, i + HALF + 1) if level(j) <= half), HALF + 1)
        span = lw + rw - 1
        width = min(span, 63)
        rise = lw
        area = sum(level(j) for j in range(i - lw + 1, i + rw)) - span * base
        assert 0 <= area < (1 << 32)
        intensity = min(prom, 65535)
        if base_log is not None:
            base_log[i] = base

        hard = (
            width <= params["hard_width"]
            and 16 * area <= prom * params["hard_ratio"]
            and i > params["near_bin"]
        )
        soft = (
            width >= params["soft_width"]
            or 16 * area >= prom * params["soft_ratio"]
            or i <= params["near_bin"]
        )
        cls = CLASS_HARD if hard else CLASS_SOFT if soft else CLASS_UNCERTAIN
        protect = int(
            width <= params["hard_width"]
            and peak > floor
            and 16 * (peak - floor) > params["keep_k"] * qg
        )
        found.append(
            {
                "bin": i,
                "peak": peak,
                "intensity": intensity,
                "width": width,
                "rise": rise,
                "cls": cls,
                "protect": protect,
                "num": level(i + 1) - level(i - 1),
                "den": 2 * (2 * peak - level(i - 1) - level(i + 1)),
            }
        )

    # List order: key highest first, then the lower bin
    found.sort(key=lambda e: (-e["protect"], -CLASS_RANK[e["cls"]], -e["peak"], e["bin"]))
    kept = found[:CANDS]

    for entry in kept:
        num, den = entry["num"], entry["den"]
        assert den >= 2
        offset = abs(num) * 256 // den
        if num < 0:
            offset = -offset
        offset = max(-128, min(128, offset))
        pos = entry["bin"] * 256 + offset - 16 * params["range_offset"]
        r = (pos * params["range_scale"]) >> 15
        clamp = int(r < 0 or r > RANGE_MAX)
        entry["frac"] = offset
        entry["range"] = max(0, min(RANGE_MAX, r))
        entry["clamp"] = clamp
    return kept, len(found)


# Shapes, in count units before the UQ16.4 scaling
def pulse(c, centre, height, sigma=1.0, reach=6):
    for j in range(int(centre) - reach, int(centre) + reach + 1):
        if 0 <= j < BINS:
            c[j] += height * math.exp(-0.5 * ((j - centre) / sigma) ** 2)


def to_counts(values):
    return [max(0, min(C_MAX, int(round(v * 16)))) for v in values]


def noisy(rng, level, n=BINS):
    # Poisson-like spread around the ambient level
    return [max(0.0, rng.gauss(level, math.sqrt(level) if level > 0 else 0.0)) for _ in range(n)]


class Writer:
    def __init__(self):
        self.groups = []
        self.stats = {"pixels": 0, "cands": 0, "found": 0, "over8": 0, "clamp": 0, "classes": {}}
        self.seen_gains = set()

    def group(self, name, **changes):
        params = dict(DEFAULT)
        params.update(changes)
        entry = {"name": name, "params": params, "pixels": []}
        self.groups.append(entry)
        return entry

    def pixel(self, group, name, c, floor, pixel=0, ambient=None, pileup=0, hold=0, q=None, t=None,
              gain=None):
        params = group["params"]
        q_auto, t_auto = noise_threshold(params, floor)
        q = q_auto if q is None else q
        t = t_auto if t is None else t
        gain = [GAIN_UNITY] * BINS if gain is None else gain
        assert len(c) == BINS and all(0 <= v <= C_MAX for v in c)
        assert len(gain) == BINS and all(0 <= v <= GAIN_MAX for v in gain)
        assert q < (1 << 13) and t < (1 << 24) and floor < (1 << 20)
        kept, found = find_candidates(c, params, floor, q, t, gain, self.seen_gains)
        ambient = min(floor, 4095) if ambient is None else ambient
        group["pixels"].append(
            {
                "name": name,
                "pixel": pixel,
                "floor": floor,
                "q": q,
                "t": t,
                "ambient": ambient,
                "pileup": pileup,
                "hold": hold,
                "c": c,
                "gain": gain,
                "kept": kept,
            }
        )
        self.stats["pixels"] += 1
        self.stats["cands"] += len(kept)
        self.stats["found"] += found
        self.stats["over8"] += int(found > CANDS)
        self.stats["clamp"] += sum(e["clamp"] for e in kept)
        for e in kept:
            self.stats["classes"][e["cls"]] = self.stats["classes"].get(e["cls"], 0) + 1
        return kept

    def write(self, path):
        lines = [str(len(self.groups))]
        for g in self.groups:
            p = g["params"]
            fields = [g["name"]] + p["taps"]
            fields += [p[k] for k in ("shift", "prom_k", "keep_k", "hard_width", "soft_width")]
            fields += [p[k] for k in ("hard_ratio", "soft_ratio", "near_bin", "range_scale")]
            fields += [p["range_offset"], p["base_half"], len(g["pixels"])]
            lines.append(" ".join(str(f) for f in fields))
            for px in g["pixels"]:
                head = [px["name"], px["pixel"], px["floor"], px["q"], px["t"], px["ambient"]]
                head += [px["pileup"], px["hold"]]
                lines.append(" ".join(str(f) for f in head))
                for row in range(0, BINS, 32):
                    lines.append(" ".join(str(v) for v in px["c"][row : row + 32]))
                for row in range(0, BINS, 64):
                    lines.append(" ".join(str(v) for v in px["gain"][row : row + 64]))
                lines.append(str(len(px["kept"])))
                for e in px["kept"]:
                    fields = [e["bin"], e["frac"], e["range"], e["clamp"], e["peak"], e["intensity"]]
                    fields += [e["width"], e["rise"], e["cls"], e["protect"]]
                    lines.append(" ".join(str(f) for f in fields))
        Path(path).write_text("\n".join(lines) + "\n")


def flat(level):
    return [level] * BINS


def directed(w, rng):
    g = w.group("directed")
    amb = 2.0
    floor = int(amb * 16)

    # Isolated pulse
    c = flat(amb)
    pulse(c, 700.3, 30.0)
    kept = w.pixel(g, "isolated_pulse", to_counts(c), floor, pixel=0)
    assert len(kept) == 1 and kept[0]["cls"] == CLASS_HARD and kept[0]["protect"]

    # Flat top: the maximum is the first bin of the plateau
    c = flat(amb)
    for j in range(1000, 1005):
        c[j] += 25.0
    c[999] += 10.0
    c[1005] += 10.0
    kept = w.pixel(g, "flat_top", to_counts(c), floor, pixel=2)
    assert len(kept) >= 1

    # Two targets a few bins apart
    c = flat(amb)
    pulse(c, 900.0, 28.0)
    pulse(c, 905.0, 20.0)
    kept = w.pixel(g, "two_targets", to_counts(c), floor, pixel=4)
    assert len(kept) == 2

    # Target on a fog tail, measured against the local baseline
    c = flat(amb)
    for j in range(400, BINS):
        c[j] += 16.0 * math.exp(-(j - 400) / 80.0)
    for j in range(380, 400):
        c[j] += 16.0 * (j - 380) / 20.0
    pulse(c, 430.0, 12.0)
    kept = w.pixel(g, "fog_tail_target", to_counts(c), floor, pixel=6)
    assert any(e["bin"] in range(428, 433) and e["cls"] == CLASS_HARD for e in kept), kept

    # Noise ripple on a broad return, with a hard target behind it
    c = flat(amb)
    for j in range(500, 600):
        c[j] += 14.0 + 3.0 * math.sin(j * 1.3) + 2.0 * math.sin(j * 2.9)
    pulse(c, 640.0, 24.0)
    kept = w.pixel(g, "ripple_broad_return", to_counts(c), floor, pixel=8)
    assert kept and kept[0]["bin"] in range(638, 643) and kept[0]["protect"], kept

    # The first bin, and with the default taps the last maximum can only be 2,046
    c = flat(amb)
    c[0] += 40.0
    c[1] += 10.0
    c[2046] += 10.0
    c[2047] += 40.0
    kept = w.pixel(g, "edge_bins", to_counts(c), floor, pixel=10)
    bins = {e["bin"] for e in kept}
    assert 0 in bins and 2046 in bins, kept

    # The last bin, with a tap set that puts the maximum there
    edge = w.group("edge_taps", taps=[1, 4, 2, 0])
    c = flat(amb)
    c[0] += 40.0
    c[2047] += 40.0
    c[2046] += 5.0
    kept = w.pixel(edge, "last_bin", to_counts(c), floor, pixel=10)
    bins = {e["bin"] for e in kept}
    assert 0 in bins and 2047 in bins, kept
    c = flat(0.0)
    c[2047] = 1.0
    c[2040] = 3.0
    kept = w.pixel(edge, "last_bin_dark", to_counts(c), 0, pixel=11, q=0, t=1)
    assert 2047 in {e["bin"] for e in kept}, kept

    # More than eight candidates, of mixed classes and protection. The nine wide and narrow pulses
    # are measured over the whole window, so that the widest are soft.
    mixed = w.group("mixed_classes", keep_k=0xF0)
    mixed_wide = w.group("mixed_classes_wide", keep_k=0xF0, base_half=32)
    for name, count, pixel, group in (
        ("many_candidates", 16, 12, mixed),
        ("nine_candidates", 9, 13, mixed_wide),
    ):
        c = flat(amb)
        for k in range(count):
            centre = 360 + 105 * k + 0.37 * k
            sigma = [0.8, 3.2, 6.0][k % 3]
            pulse(c, centre, 12.0 + 2.5 * k, sigma=sigma, reach=20)
        kept = w.pixel(group, name, to_counts(c), floor, pixel=pixel)
        assert len({(e["cls"], e["protect"]) for e in kept}) >= 3, kept

    # Ties on the key: equal peaks keep bin order
    c = flat(amb)
    for k in range(11):
        pulse(c, 400 + 120 * k, 20.0)
    kept = w.pixel(g, "equal_peaks", to_counts(c), floor, pixel=14)
    assert len(kept) == CANDS

    # Dark scene, no candidate
    w.pixel(g, "empty", [0] * BINS, 0, pixel=1)

    # Saturated counts
    c = [C_MAX if 1200 <= j < 1203 else 0 for j in range(BINS)]
    w.pixel(g, "saturated_counts", c, 0, pixel=3)


def range_limits(w):
    floor = 32
    base = flat(2.0)

    def shape(bins):
        c = list(base)
        for b in bins:
            pulse(c, b, 30.0)
        c[0] += 40.0
        c[2047] += 40.0
        return to_counts(c)

    bins = [5.3, 40.0, 1000.0, 2040.6]
    g = w.group("range_offset_max", range_offset=32767, range_scale=65535)
    kept = w.pixel(g, "offset_max", shape(bins), floor, pixel=5)
    assert all(e["clamp"] and e["range"] == 0 for e in kept)
    g = w.group("range_offset_min", range_offset=-32768, range_scale=65535)
    kept = w.pixel(g, "offset_min", shape(bins), floor, pixel=7)
    assert any(e["clamp"] and e["range"] == RANGE_MAX for e in kept)
    g = w.group("range_scale_zero", range_offset=-32768, range_scale=0)
    w.pixel(g, "scale_zero", shape(bins), floor, pixel=9)
    g = w.group("range_scale_max", range_offset=0, range_scale=65535)
    w.pixel(g, "scale_max", shape(bins), floor, pixel=11)
    g = w.group("range_near_zero", range_offset=5, range_scale=38373)
    w.pixel(g, "offset_small", shape([0.4, 5.0, 300.0]), floor, pixel=13)


def extremes(w, rng):
    floor = 48
    g = w.group("wide_taps", taps=[255, 255, 255, 255], shift=0)
    c = flat(3.0)
    pulse(c, 800.0, 20000.0, sigma=2.0)
    pulse(c, 1500.0, 50.0)
    w.pixel(g, "taps_saturate", to_counts(c), floor, pixel=15)
    g = w.group("tap_shape", taps=[0, 8, 1, 200], shift=9, prom_k=0, keep_k=0, hard_width=63,
                soft_width=63, hard_ratio=255, soft_ratio=0, near_bin=0)
    c = noisy(rng, 4.0)
    pulse(c, 1234.0, 40.0, sigma=2.0)
    w.pixel(g, "odd_taps", to_counts(c), floor, pixel=0)
    g = w.group("all_soft", taps=[1, 3, 3, 1], shift=3, near_bin=2047, prom_k=255, keep_k=255)
    c = noisy(rng, 3.0)
    for k in range(10):
        pulse(c, 150 + 180 * k, 40.0 + 4 * k)
    w.pixel(g, "near_all", to_counts(c), floor, pixel=1)
    g = w.group("zero_threshold", min_height=0, thr_k=0, prom_k=0, noise_min=0)
    c = noisy(rng, 0.5)
    w.pixel(g, "ripples_everywhere", to_counts(c), 0, pixel=2, q=0, t=0)


def boundaries(w):
    """Shapes written directly as levels, with taps that pass c through unchanged."""
    ident = {"taps": [0, 1, 0, 0], "shift": 0}

    def levels(spots):
        c = [0] * BINS
        for start, values in spots:
            for k, v in enumerate(values):
                c[start + k] = v
        return c

    g = w.group("window_edges", base_half=32, **ident)
    # Half-level crossing at distance 32 on the left, then on the right
    spots = [(968, [100] + [900] * 31 + [1000, 0])]
    spots.append((1100, [0, 1000] + [900] * 31 + [100]))
    # Farthest side minimum at distance 32, with a lower level just outside the window
    spots.append((1300, [10, 100] + [600] * 31 + [1000, 50]))
    spots.append((1400, [50, 1000] + [600] * 31 + [100, 10]))
    # Higher level at distance 31 with a low level behind it, and an equal level that is not higher
    kept = w.pixel(g, "window_edges", levels(spots), 0, q=1, t=1)
    got = {e["bin"]: e for e in kept}
    assert got[1000]["rise"] == 32 and got[1101]["width"] == 32, got
    assert {1333, 1401} <= set(got), got
    spots = [(1500, [5, 2000] + [600] * 30 + [1000, 0])]
    spots.append((1600, [0, 1000, 700, 1000, 700, 300, 0]))
    # Plateau: the maximum is its first bin
    spots.append((1700, [0, 500, 800, 800, 800, 400, 0]))
    kept = w.pixel(g, "higher_and_equal", levels(spots), 0, q=1, t=1)
    assert {1532, 1601, 1603, 1702} <= {e["bin"] for e in kept}, kept

    # Threshold, prominence and keep limits met exactly and missed by one
    g = w.group("equal_limits", prom_k=16, keep_k=16, **ident)
    spots = [(300, [0, 1000, 0])]
    w.pixel(g, "threshold_equal", levels(spots), 0, q=1, t=1000)
    kept = w.pixel(g, "threshold_above", levels(spots), 0, q=1, t=1001)
    assert not kept
    spots = [(900, [0, 200, 1000, 400, 0])]
    kept = w.pixel(g, "prom_equal", levels(spots), 0, q=1000, t=1)
    assert len(kept) == 1, kept
    kept = w.pixel(g, "prom_above", levels(spots), 0, q=1001, t=1)
    assert not kept
    kept = w.pixel(g, "keep_equal", levels(spots), 700, q=300, t=1)
    assert kept and not kept[0]["protect"]
    kept = w.pixel(g, "keep_above", levels(spots), 700, q=299, t=1)
    assert kept and kept[0]["protect"]
    g2 = w.group("floor_equal", prom_k=0, keep_k=0, **ident)
    kept = w.pixel(g2, "floor_equal", levels(spots), 1000, q=0, t=1)
    assert kept and not kept[0]["protect"]
    kept = w.pixel(g2, "floor_below", levels(spots), 999, q=0, t=1)
    assert kept and kept[0]["protect"]

    # Class ratios and widths at their limits: one spike has P = area = 1000 and width 1
    spike = levels([(1000, [0, 1000, 0]), (1200, [0, 500, 1000, 500, 0])])
    for name, changes in (
        ("hard_ratio_equal", {"hard_ratio": 16, "soft_ratio": 255}),
        ("soft_ratio_equal", {"hard_ratio": 15, "soft_ratio": 16}),
        ("ratio_between", {"hard_ratio": 15, "soft_ratio": 17}),
        ("hard_width_equal", {"hard_width": 1, "soft_width": 3}),
        ("soft_width_equal", {"hard_width": 0, "soft_width": 1}),
        ("near_bin_equal", {"near_bin": 1001}),
        ("near_bin_below", {"near_bin": 1000}),
    ):
        g = w.group(name, **ident, **changes)
        w.pixel(g, name, spike, 0, q=1, t=1)

    # Filter sums just above 2^24 saturate
    g = w.group("sum_saturates", taps=[255, 255, 255, 255], shift=0)
    c = [0] * BINS
    for j in range(600, 604):
        c[j] = 20000
    for j in range(800, 830):
        c[j] = 15000 + 500 * (j - 800)
    w.pixel(g, "sum_saturates", c, 0, q=1, t=1)


def baseline_reach(w):
    """Side minima cut at BASE_HALF: dips on a pedestal, next to a higher level, and a fog flank."""
    ident = {"taps": [0, 1, 0, 0], "shift": 0}
    pedestal, peak, dip, deep, higher = 300, 1000, 200, 50, 1100
    spacing = 60
    first = 420

    def spikes(count, place):
        """count spikes on a pedestal, each shaped by place(c, centre, index)."""
        c = [0] * BINS
        for j in range(first - HALF - 2, first + spacing * (count - 1) + HALF + 3):
            c[j] = pedestal
        centres = [first + spacing * k for k in range(count)]
        for k, centre in enumerate(centres):
            c[centre] = peak + 10 * k
            place(c, centre, k)
        return c, centres

    for reach in (1, 8, 32):
        g = w.group(f"base_half_{reach}", base_half=reach, **ident)

        # A dip at distance d on the tested side, a deeper one beside the peak on the other. The
        # baseline is the dip when d <= BASE_HALF, and the pedestal otherwise.
        distances = {1, 2, reach - 1, reach, reach + 1, reach + 2, HALF, HALF + 1}
        distances = sorted(distances & set(range(1, HALF + 2)))
        assert len(distances) <= CANDS
        for side in (-1, 1):
            def place(c, centre, k, side=side):
                c[centre + side * distances[k]] = dip
                c[centre - side] = deep

            c, centres = spikes(len(distances), place)
            name = f"reach_{'left' if side < 0 else 'right'}_{reach}"
            bases = {}
            find_candidates(c, g["params"], 0, 1, 1, base_log=bases)
            kept = w.pixel(g, name, c, 0, q=1, t=1)
            assert set(centres) <= {e["bin"] for e in kept}, kept
            for k, centre in enumerate(centres):
                want = dip if distances[k] <= reach else pedestal
                assert bases[centre] == want, (name, distances[k], bases[centre], want)

        # A higher level at distance h ends the side before BASE_HALF does when h <= BASE_HALF + 1,
        # so the dip just inside it counts, and a lower one just beyond it never does
        heights = [h for h in (reach, reach + 1, reach + 2, 2) if 2 <= h <= HALF]
        heights = sorted(set(heights))
        for side in (-1, 1):
            def place(c, centre, k, side=side):
                h = heights[k]
                c[centre + side * h] = higher + 10 * k
                c[centre + side * (h - 1)] = dip
                if h < HALF:
                    c[centre + side * (h + 1)] = deep
                c[centre - side] = deep

            c, centres = spikes(len(heights), place)
            name = f"reach_higher_{'left' if side < 0 else 'right'}_{reach}"
            bases = {}
            find_candidates(c, g["params"], 0, 1, 1, base_log=bases)
            kept = w.pixel(g, name, c, 0, q=1, t=1)
            assert set(centres) <= {e["bin"] for e in kept}, kept
            for k, centre in enumerate(centres):
                want = dip if heights[k] - 1 <= reach else pedestal
                assert bases[centre] == want, (name, heights[k], bases[centre], want)

    # A narrow target on a flat fog pedestal and on the flank of a fog return, with the default
    # filter. Within eight bins the baseline is the fog, so the target stays narrow and hard. Over
    # the whole window it is the clear air, and the half level falls on the fog.
    amb = 2.0
    floor = int(amb * 16)
    c = flat(amb)
    for j in range(600, 640):
        c[j] += 20.0
    pulse(c, 620.0, 20.0)
    for j in range(1200, BINS):
        c[j] += 30.0 * math.exp(-(j - 1200) / 40.0)
    for j in range(1185, 1200):
        c[j] += 30.0 * (j - 1185) / 15.0
    pulse(c, 1218.0, 20.0)
    fog = to_counts(c)
    found = {}
    for reach in (1, 8, 32):
        g = w.group(f"pedestal_{reach}", base_half=reach)
        kept = w.pixel(g, f"pedestal_{reach}", fog, floor, pixel=reach % 16)
        for target in (620, 1218):
            near = [e for e in kept if abs(e["bin"] - target) <= 2]
            found[reach, target] = near[0] if near else None
    for target in (620, 1218):
        narrow, wide = found[8, target], found[32, target]
        assert narrow and narrow["cls"] == CLASS_HARD and narrow["width"] <= DEFAULT["hard_width"]
        assert wide and wide["cls"] != CLASS_HARD, wide
        assert wide["width"] > narrow["width"], (narrow, wide)


def exact_ranges(w):
    """Offsets and scales that put a range exactly on 0, -1 and the top of the field."""
    ident = {"taps": [0, 1, 0, 0], "shift": 0}
    c = [0] * BINS
    for start, values in ((40, [0, 1000, 210]), (700, [0, 1000, 0]), (2040, [300, 1000, 0])):
        for k, v in enumerate(values):
            c[start + k] = v

    def first_candidates(params):
        kept, _ = find_candidates(c, params, 0, 1, 1)
        return kept

    base = dict(DEFAULT)
    base.update(ident)
    probe = first_candidates(base)
    targets = {
        "range_top": RANGE_MAX,
        "range_over_top": RANGE_MAX + 1,
        "range_zero": 0,
        "range_minus_one": -1,
    }
    for name, target in targets.items():
        found = None
        for entry in probe:
            for offset in range(-(1 << 15), 1 << 15, 7):
                pos = entry["bin"] * 256 + entry["frac"] - 16 * offset
                if target > 0 and pos > 0:
                    scale = -((-target * 32768) // pos)
                elif target == 0 and pos > 0:
                    scale = 32767 // pos
                elif target < 0 and pos < 0:
                    scale = 32768 // -pos
                else:
                    continue
                if 0 < scale < (1 << 16) and (pos * scale) >> 15 == target:
                    found = (offset, scale)
                    break
            if found:
                break
        assert found, name
        g = w.group(name, range_offset=found[0], range_scale=found[1], **ident)
        kept = w.pixel(g, name, c, 0, q=1, t=1)
        r = [(e["bin"] * 256 + e["frac"] - 16 * found[0]) * found[1] >> 15 for e in kept]
        assert target in r, (name, r)


# Pile-up: raw counts of a pixel whose D = N - S runs down, with the corrected counts and gain codes
# that pass 1 writes. The correction is taken in floating point, which pass 2 does not mind.
def piled_up(raw, n, dmin=8):
    c = [0] * BINS
    gain = [GAIN_MAX] * BINS
    d = n
    for i, h in enumerate(raw):
        if d < dmin or (h > 0 and d <= h):
            return c, gain, i
        gain[i] = min(GAIN_MAX, (4 * n + d // 2) // d)
        c[i] = min(C_MAX, int(round(-n * math.log(1.0 - h / d) * 16))) if h else 0
        d -= h
    return c, gain, BINS


def block_floor(c, cut):
    """Noise floor of pass 1 with the whole range in window."""
    means = []
    for k in range(BINS // 64):
        total = sum(c[64 * k : 64 * k + 64])
        used = cut - 64 * k
        if used >= 64:
            means.append(total >> 6)
        elif used >= 8:
            means.append((total * ((1 << 16) // used)) >> 16)
    means.sort()
    return means[len(means) // 4] if means else 0


def sun_raw(rng, n, rate, targets=(), bins=BINS):
    """First-photon counts of n shot-SPADs under sun at rate photons per bin, with extra targets."""
    raw = [0] * BINS
    d = n
    for i in range(bins):
        extra = sum(a * math.exp(-0.5 * (i - b) ** 2) for b, a in targets)
        p = 1.0 - math.exp(-(rate + extra))
        h = sum(1 for _ in range(d) if rng.random() < p) if d > 0 else 0
        raw[i] = min(h, 4095)
        d -= h
    return raw


def gains(w, rng):
    ident = {"taps": [0, 1, 0, 0], "shift": 0}

    # Limits with the gain code of the maximum's bin, and other codes all around it. Code 16 gives
    # SQRT_GAIN 32, so Qg = 2Q.
    g = w.group("gain_limits", prom_k=16, keep_k=16, **ident)
    c = [0] * BINS
    c[900:905] = [0, 200, 1000, 400, 0]
    around = [GAIN_MAX] * BINS
    around[902] = 16
    kept = w.pixel(g, "gain_prom_equal", c, 0, q=500, t=1, gain=around)
    assert len(kept) == 1, kept
    kept = w.pixel(g, "gain_prom_above", c, 0, q=501, t=1, gain=around)
    assert not kept
    kept = w.pixel(g, "gain_keep_equal", c, 700, q=150, t=1, gain=around)
    assert kept and not kept[0]["protect"]
    kept = w.pixel(g, "gain_keep_above", c, 700, q=149, t=1, gain=around)
    assert kept and kept[0]["protect"]
    # The threshold still uses Q: a code of 0 makes Qg zero but the level must reach T
    zero = [0] * BINS
    kept = w.pixel(g, "gain_zero", c, 0, q=4000, t=1000, gain=zero)
    assert kept and kept[0]["protect"]
    kept = w.pixel(g, "gain_zero_threshold", c, 0, q=4000, t=1001, gain=zero)
    assert not kept
    # Truncation of Q SQRT_GAIN >> 4: code 5 gives 18, and Q = 57 gives Qg = 64 (1026 >> 4)
    five = [5] * BINS
    c = [0] * BINS
    c[900:905] = [0, 10, 64, 10, 0]
    kept = w.pixel(g, "gain_truncation", c, 0, q=57, t=1, gain=five)
    assert scaled_noise(57, 5) == 64 and len(kept) == 1 and not kept[0]["protect"], kept
    kept = w.pixel(g, "gain_truncation_above", c, 0, q=58, t=1, gain=five)
    assert scaled_noise(58, 5) == 65 and not kept

    # Every code at the maxima of one pixel, on spikes of rising prominence
    g = w.group("gain_sweep", prom_k=0x30, keep_k=0x50, **ident)
    c = [0] * BINS
    code = [GAIN_UNITY] * BINS
    for k in range(GAIN_MAX + 1):
        centre = 8 * k + 3
        c[centre] = 300 + 37 * k % 900
        code[centre] = (k * 97) % (GAIN_MAX + 1)
    w.pixel(g, "gain_sweep", c, 100, q=40, t=1, gain=code)

    # A late photon just before the cut-off. Its corrected count is N/D times that of an early one,
    # and without the gain it would be kept as a protected echo.
    g = w.group("gain_pileup")
    found = False
    for attempt in range(40):
        n = 400
        raw = sun_raw(rng, n, 0.004, targets=((150.0, 0.05),))
        c, code, cut = piled_up(raw, n)
        if cut >= BINS - 40 or cut < 400:
            continue
        # a lone photon a few bins before the cut-off, where D is small
        late = cut - rng.randrange(3, 8)
        if raw[late] or any(raw[late - 6 : late + 6 + 1]) and attempt < 30:
            continue
        raw[late] = 1
        c, code, cut = piled_up(raw, n)
        if cut <= late:
            continue
        floor = block_floor(c, cut)
        plain, _ = find_candidates(c, DEFAULT, floor, *noise_threshold(DEFAULT, floor))
        scaled, _ = find_candidates(c, DEFAULT, floor, *noise_threshold(DEFAULT, floor), code)
        near = range(late - 3, late + 3)
        if not any(e["bin"] in near and e["protect"] for e in plain):
            continue
        if any(e["bin"] in near and e["protect"] for e in scaled):
            continue
        w.pixel(g, f"late_photon_{attempt}", c, floor, pixel=attempt % 16, pileup=1, gain=code)
        found = True
        break
    assert found

    # Sunlit pixels cut off at various depths, with a target behind the sun
    for k in range(8):
        n = rng.choice((64, 256, 1024, 6400, 65520))
        rate = rng.choice((0.0005, 0.002, 0.01, 0.05))
        target = (rng.uniform(20, 1500), rng.uniform(0.02, 1.0))
        raw = sun_raw(rng, n, rate, targets=(target,))
        c, code, cut = piled_up(raw, n, dmin=rng.choice((0, 8, 32)))
        floor = block_floor(c, cut)
        w.pixel(g, f"sunlit_{k}", c, floor, pixel=k, pileup=int(cut < BINS), gain=code,
                hold=rng.choice((0, 5)))


def random_gain(rng, counts):
    """Gain codes for a random pixel: unity, a rising profile up to a cut-off, or any code per bin."""
    choice = rng.random()
    if choice < 0.5:
        return counts, None
    if choice < 0.75:
        return counts, [rng.randrange(GAIN_MAX + 1) for _ in range(BINS)]
    cut = rng.randrange(64, BINS + 200)
    depth = rng.uniform(0.5, 1.0)
    code = []
    for i in range(BINS):
        # N/D of a D that falls to (1 - depth) N at the cut-off
        ratio = 1.0 / (1.0 - depth * min(i, cut) / cut)
        code.append(GAIN_MAX if i >= cut else min(GAIN_MAX, int(round(4 * ratio))))
    counts = [v if i < cut else 0 for i, v in enumerate(counts)]
    return counts, code


def random_group(w, rng, index, pixels, gain_rng):
    params = {
        "taps": [rng.choice([0, 1, 2, 3, 4, 8, 16, 255]) for _ in range(4)],
        "shift": rng.randrange(16),
        "prom_k": rng.randrange(256),
        "keep_k": rng.randrange(256),
        "hard_width": rng.randrange(64),
        "soft_width": rng.randrange(64),
        "hard_ratio": rng.randrange(256),
        "soft_ratio": rng.randrange(256),
        "near_bin": rng.randrange(BINS),
        "range_scale": rng.randrange(1 << 16),
        "range_offset": rng.randrange(-(1 << 15), 1 << 15),
        "base_half": rng.choice((1, 8, 32, rng.randrange(1, HALF + 1))),
    }
    if rng.random() < 0.5:
        params.update({k: DEFAULT[k] for k in ("taps", "shift", "hard_width", "soft_width")})
        params.update({"hard_ratio": DEFAULT["hard_ratio"], "soft_ratio": DEFAULT["soft_ratio"]})
    if sum(params["taps"]) == 0:
        params["taps"][1] = 1
    g = w.group(f"random{index}", **params)
    for k in range(pixels):
        amb = rng.choice([0.0, 0.3, 1.0, 4.0, 20.0, 200.0])
        c = noisy(rng, amb)
        for _ in range(rng.randrange(12)):
            pulse(c, rng.uniform(-2, BINS + 2), rng.uniform(2, 80) * max(1.0, math.sqrt(amb)),
                  sigma=rng.choice([0.6, 1.0, 2.0, 6.0]), reach=25)
        if rng.random() < 0.3:
            start = rng.randrange(BINS - 200)
            for j in range(start, start + rng.randrange(30, 200)):
                c[j] += rng.uniform(5, 25) + 4 * math.sin(j * rng.uniform(0.5, 3))
        counts = to_counts(c)
        if rng.random() < 0.1:
            counts = [min(C_MAX, v << rng.randrange(1, 8)) for v in counts]
        floor = min((1 << 20) - 1, int(amb * 16))
        own = rng.random() < 0.2
        q = rng.randrange(1 << 13) if own else None
        t = rng.randrange(1 << 12) if own else None
        counts, code = random_gain(gain_rng, counts)
        w.pixel(g, f"random{index}_{k}", counts, floor, pixel=rng.randrange(16),
                ambient=rng.randrange(4096), pileup=rng.randrange(2),
                hold=rng.choice([0, 0, 0, 1, 5, 40, 300]), q=q, t=t, gain=code)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-groups", type=int, default=16)
    parser.add_argument("--random-pixels", type=int, default=8)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    w = Writer()
    directed(w, rng)
    range_limits(w)
    extremes(w, rng)
    boundaries(w)
    exact_ranges(w)
    baseline_reach(w)
    # The gain cases draw from their own generator, so the other cases stay as they were
    gain_rng = random.Random(args.seed + 1000)
    gains(w, gain_rng)
    for index in range(args.random_groups):
        random_group(w, rng, index, args.random_pixels, gain_rng)

    out = Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    w.write(out / "cases.txt")
    s = w.stats
    assert w.seen_gains == set(range(GAIN_MAX + 1)), sorted(set(range(GAIN_MAX + 1)) - w.seen_gains)
    print(
        f"{len(w.groups)} groups, {s['pixels']} pixels, {s['found']} candidates found, "
        f"{s['cands']} kept, {s['over8']} pixels over eight, {s['clamp']} clamped ranges, "
        f"classes {dict(sorted(s['classes'].items()))}, {len(w.seen_gains)} gain codes at maxima"
    )


if __name__ == "__main__":
    main()
