#!/usr/bin/env python3
"""Interference monitor score: flagged windows with and without a synchronous pulsed sensor."""

import argparse
import math
import os
import sys
from collections import defaultdict

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import kl_xcorr_model as xm  # noqa: E402

MIN_WINDOWS = 200
MIN_FLAGGED = 0.99
MAX_FLAGGED = 0.01
SPAN_LOG2 = 8

# Scene classes of the chained bench's monitor test, in print order
CLEAN_CLASSES = ("targets", "fog", "rain", "sun", "wall", "glass")
INTERFERED_CLASSES = ("targets", "wall", "glass")
CLASS_NAMES = {"targets": "hard targets up to the lane's full rate", "fog": "fog",
               "rain": "rain", "sun": "full sun", "wall": "a wall in all 16 lanes",
               "glass": "the cover-glass return in every shot"}

LATCH_NAMES = {
    xm.REG_STATUS: "status",
    xm.REG_MON_PEAK: "peak",
    xm.REG_MON_MEAN: "mean",
    xm.REG_MON_TOTAL_A: "total_a",
    xm.REG_MON_TOTAL_B: "total_b",
    xm.REG_MON_SHOTS: "shots",
}


class ScoreError(Exception):
    pass


def read_run(run_dir):
    """MON_CFG of one run and its windows as dicts of class and latched values, in order."""
    path = os.path.join(run_dir, "scene.txt")
    classes = {}
    mon_cfg = None
    table = {}
    reads = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "window":
                classes[int(parts[1])] = parts[2]
            elif parts[0] == "xapb" and int(parts[2], 16) == xm.REG_MON_CFG:
                if mon_cfg is not None:
                    raise ScoreError(f"{path}: MON_CFG written more than once")
                mon_cfg = int(parts[3], 16) & xm.MON_CFG_MASK
            elif parts[0] == "xapb" and 0 <= int(parts[2], 16) - xm.REG_TABLE_BASE < 4 * xm.ENTRIES:
                table[(int(parts[2], 16) - xm.REG_TABLE_BASE) >> 2] = int(parts[3], 16)
            elif parts[0] == "xread":
                reads.append((int(parts[2], 16), int(parts[3], 16)))
    if mon_cfg is None:
        raise ScoreError(f"{path}: no MON_CFG write")
    settings = {"window": max(mon_cfg & 0xFF, 1), "k": mon_cfg >> 8 & 0xFF,
                "min": mon_cfg >> 16 & 0xFFF, "table": table_rule(table)}

    windows = []
    current = None
    flagged_before = 0
    for address, data in reads:
        if address == xm.REG_MON_COUNT:
            ended = data & 0xFFFF
            index = ended - 1
            if windows and index == windows[-1]["index"]:
                # a closing read of the same window
                current = None
                continue
            if index != len(windows):
                raise ScoreError(f"{path}: MON_COUNT reads {ended} windows after {len(windows)}")
            if index not in classes:
                raise ScoreError(f"{path}: no scene class for window {index}")
            name = classes[index]
            current = {"run": run_dir, "index": index, "flag": (data >> 16) - flagged_before,
                       "class": name.split("+")[0], "interfered": name.endswith("+interferer")}
            flagged_before = data >> 16
            windows.append(current)
        elif current is not None and address in LATCH_NAMES:
            current[LATCH_NAMES[address]] = data
    for window in windows:
        if window["flag"] not in (0, 1) or "shots" not in window:
            raise ScoreError(f"{path}: window {window['index']} was not read whole")
        window["undecided"] = window["status"] >> 22 & 1
        if window["status"] >> 21 & 1 != window["flag"]:
            raise ScoreError(f"{path}: window {window['index']}: STATUS.FLAG and the flagged "
                             f"count disagree")
        window["peak"], window["bin"] = window["peak"] & 0xFFF, window["peak"] >> 16 & 0xFF
        window["mean"], window["excess"] = window["mean"] & 0xFFF, window["mean"] >> 16 & 0xFFF
        window["shots_a"], window["shots_b"] = window["shots"] & 0xFF, window["shots"] >> 16 & 0xFF
        if window["shots_a"] + window["shots_b"] != settings["window"]:
            raise ScoreError(f"{path}: window {window['index']} holds "
                             f"{window['shots_a'] + window['shots_b']} shots")
        if window["class"] not in CLEAN_CLASSES:
            raise ScoreError(f"{path}: unknown scene class {window['class']}")
    if not windows:
        raise ScoreError(f"{path}: no monitor windows read")
    return settings, windows


def table_rule(table):
    """Which rule the code table written in a run follows."""
    if len(table) != xm.ENTRIES:
        return "incomplete"
    if all(table[entry] >> (SPAN_LOG2 - 1) & 1 == entry % 2 for entry in table):
        return "alternating halves"
    return "random"


def flag_with(window, length, k, minimum):
    """(excess, undecided, flag) of a window's latches under other settings."""
    return xm.decide(window["peak"], window["mean"], window["shots_a"], window["shots_b"], length,
                     k, minimum)


def load(run_dirs):
    """Windows of several runs, which must share one MON_CFG."""
    settings = None
    windows = []
    for run_dir in run_dirs:
        run_settings, run_windows = read_run(run_dir)
        if settings is not None and run_settings != settings:
            raise ScoreError(f"{run_dir}: MON_CFG {run_settings} differs from {settings}")
        settings = run_settings
        windows += run_windows

    # The specification's formula must give what the design latched
    for window in windows:
        expected = flag_with(window, settings["window"], settings["k"], settings["min"])
        if expected != (window["excess"], window["undecided"], window["flag"]):
            raise ScoreError(f"{describe(window)}: the latched EXCESS, UNDECIDED and FLAG do not "
                             f"follow from PEAK, MEAN and SHOTS (expected {expected})")
    return settings, windows


def describe(window):
    return (f"{window['run']} window {window['index']} ({window['class']}"
            f"{' with the sensor' if window['interfered'] else ''}): PEAK {window['peak']} at bin "
            f"{window['bin']}, MEAN {window['mean']}, EXCESS {window['excess']}, totals "
            f"{window['total_a']} and {window['total_b']}, shots {window['shots_a']} and "
            f"{window['shots_b']}, flag {window['flag']}, undecided {window['undecided']}")


def rate_line(label, group, target, above):
    flagged = sum(w["flag"] for w in group)
    undecided = sum(w["undecided"] for w in group)
    value = flagged / len(group) if group else float("nan")
    enough = len(group) >= MIN_WINDOWS
    met = enough and ((value >= target) if above else (value <= target))
    verdict = "ok" if met else ("FAIL (too few windows)" if not enough else "MISSED")
    bound = "at least" if above else "at most"
    return (f"windows {label}: flagged {flagged} of {len(group)} = {value:.2%} ({bound} "
            f"{target:.0%}, at least {MIN_WINDOWS} windows), {undecided} undecided, {verdict}",
            enough, met)


def score(args, out):
    """Rates of the scored runs against the targets; returns the exit status."""
    settings, windows = load(args.run)
    interfered = [w for w in windows if w["interfered"]]
    clean = [w for w in windows if not w["interfered"]]
    out.append(f"Interference monitor, correlator alone on the plant, 256 ns span, WINDOW "
               f"{settings['window']}, K {settings['k'] / 16:g}, MIN {settings['min']}, "
               f"code table of {settings['table']}, {len(args.run)} runs. Undecided windows "
               f"count as not flagged.")
    failed = False
    missed = False
    for label, group, target, above in (
            ("with a pulsed sensor locked to our slots, one photon per shot per lane", interfered,
             MIN_FLAGGED, True),
            ("without another sensor", clean, MAX_FLAGGED, False)):
        text, enough, met = rate_line(label, group, target, above)
        out.append(text)
        failed |= not enough
        missed |= enough and not met
    for interfered_side, names in ((True, INTERFERED_CLASSES), (False, CLEAN_CLASSES)):
        for name in names:
            group = [w for w in windows if w["class"] == name and w["interfered"] == interfered_side]
            side = "with the sensor" if interfered_side else "alone"
            if not group:
                out.append(f"  {CLASS_NAMES[name]}, {side}: no windows FAIL")
                failed = True
                continue
            excess = sorted(w["excess"] for w in group)
            out.append(f"  {CLASS_NAMES[name]}, {side}: flagged {sum(w['flag'] for w in group)} "
                       f"of {len(group)}, {sum(w['undecided'] for w in group)} undecided, EXCESS "
                       f"{excess[0]} to {excess[-1]}, MEAN up to "
                       f"{max(w['mean'] for w in group)}")
    out.append("Misses:")
    for window in interfered:
        if not window["flag"]:
            out.append(f"  not flagged: {describe(window)}")
    for window in clean:
        if window["flag"]:
            out.append(f"  flagged: {describe(window)}")

    # Printed only: the pulsed sensor seen over a wider spread of raw times across the pixels
    if args.wide:
        wide_settings, wide = load(args.wide)
        if wide_settings != settings:
            raise ScoreError(f"the wide runs use MON_CFG {wide_settings}, not {settings}")
        group = [w for w in wide if w["interfered"]]
        flagged = sum(w["flag"] for w in group)
        out.append(f"Printed only, the pulsed sensor spread over {args.wide_ns:g} ns across the "
                   f"pixels: flagged {flagged} of {len(group)} = "
                   f"{flagged / max(len(group), 1):.2%}, windows without it flagged "
                   f"{sum(w['flag'] for w in wide if not w['interfered'])} of "
                   f"{sum(1 for w in wide if not w['interfered'])}")
    out.append("FAIL" if failed else "MISSED" if missed else "PASS")
    # A missed target (3) is told apart from a score that could not run (1)
    return 1 if failed else 3 if missed else 0


# Tuning: K and MIN by the margin of the worst windows that the targets do not allow to miss

def tune_one(windows, length):
    """Best (K, MIN) for one window length, with its rates and margin, or None."""
    import numpy as np

    excess = np.array([w["excess"] for w in windows], dtype=float)
    mean = np.array([w["mean"] for w in windows], dtype=float)
    undecided = np.array([w["undecided"] for w in windows], dtype=bool)
    interfered = np.array([w["interfered"] for w in windows], dtype=bool)
    allowed_miss = math.floor((1.0 - MIN_FLAGGED) * interfered.sum())
    allowed_false = math.floor(MAX_FLAGGED * (~interfered).sum())
    minima = np.arange(4096, dtype=float)[:, None]
    log_excess = np.log(np.maximum(excess, 0.5))
    best = None
    for k in range(256):
        # Log-margin of each window against both terms, positive when the window is flagged
        min_margin = log_excess - np.log(minima + 0.5)
        root = (k / 16.0) * np.sqrt(mean)
        root_margin = np.where(root > 0, log_excess - np.log(np.maximum(root, 1e-9)), np.inf)
        margin = np.minimum(min_margin, root_margin)
        margin = np.where(undecided, -np.inf, margin)
        flagged = margin > 0
        hit = flagged[:, interfered].mean(axis=1)
        false = flagged[:, ~interfered].mean(axis=1)
        want = np.sort(margin[:, interfered], axis=1)[:, allowed_miss]
        avoid = np.sort(-margin[:, ~interfered], axis=1)[:, allowed_false]
        worth = np.minimum(want, avoid)
        index = int(np.argmax(worth))
        if best is None or worth[index] > best[0]:
            best = (float(worth[index]), k, index, float(hit[index]), float(false[index]))
    worth, k, minimum, hit, false = best
    return {"window": length, "k": k, "min": minimum, "hit": hit, "false": false,
            "margin": worth, "windows": len(windows), "interfered": int(interfered.sum())}


def tune(args, out):
    """K and MIN for each window length of the tuning runs, and the length with the widest margin."""
    by_length = defaultdict(list)
    for run_dir in args.run:
        settings, windows = read_run(run_dir)
        by_length[settings["window"]].append(run_dir)
    results = []
    for length in sorted(by_length):
        settings, windows = load(by_length[length])
        result = tune_one(windows, length)
        results.append(result)
        out.append(f"WINDOW {length}: K {result['k'] / 16:g} (field {result['k']}), MIN "
                   f"{result['min']}, flagged {result['hit']:.2%} with the sensor and "
                   f"{result['false']:.2%} without, margin {result['margin']:+.3f} (log), "
                   f"{result['windows']} windows from {len(by_length[length])} runs, code "
                   f"table of {settings['table']}")
    chosen = max(results, key=lambda item: item["margin"])
    out.append(f"Chosen: WINDOW {chosen['window']}, K field {chosen['k']}, MIN {chosen['min']}")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", action="append", required=True, help="run folder")
    parser.add_argument("--wide", action="append", default=[],
                        help="run folder of the wider spread, printed only")
    parser.add_argument("--wide-ns", type=float, default=32.0, help="spread of the wide runs")
    parser.add_argument("--tune", action="store_true",
                        help="choose K and MIN for each window length of the runs")
    parser.add_argument("--report", help="the same text, written to a file")
    args = parser.parse_args(argv)

    out = []
    try:
        status = tune(args, out) if args.tune else score(args, out)
    except (OSError, ValueError, ScoreError) as err:
        out.append(f"FAIL {err}")
        status = 1
    text = "\n".join(out) + "\n"
    sys.stdout.write(text)
    if args.report:
        with open(args.report, "w") as handle:
            handle.write(text)
    return status


if __name__ == "__main__":
    sys.exit(main())
