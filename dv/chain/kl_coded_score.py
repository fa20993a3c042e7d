#!/usr/bin/env python3
"""Core's weather, ranging and peak-SNR figures in coded operation, from the chained runs."""

import argparse
import os
import sys
from collections import defaultdict

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import kl_check  # noqa: E402
import kl_float  # noqa: E402
import kl_ghost_score as kgs  # noqa: E402
import kl_model as km  # noqa: E402
import kl_weather_score as kws  # noqa: E402

# The core's own targets
MIN_WEATHER_PIXELS = 2000
MIN_FOG = 0.95
MIN_RAIN = 0.95
MIN_HARD = 0.99
RMS_LIMIT = 0.1
MIN_RANGING_SNR = 10.0

# Peak SNR as the benches draw it: the peak bin holds 45% of a target's photons over 64 shots
SHOTS = 64
PEAK_SHARE = 0.45

# A target is kept when a reported echo, centred one bin past its bin, lies within two bins
MATCH_BINS = 2.0

# Sweep levels are 0.5 apart, and a level is kept when its target is found in this share of pixels
SWEEP_STEP = 0.5
SWEEP_KEPT = 0.99
REG_FILTER = 0x058


class ScoreError(Exception):
    pass


def peak_snr(amplitude, sun):
    signal = PEAK_SHARE * amplitude * SHOTS
    return signal / (signal + sun * SHOTS) ** 0.5


def read_scene(path):
    """Hard targets as {(frame, pixel): [(bin, amplitude)]}, sun per (frame, pixel), PROM_K."""
    targets = defaultdict(list)
    sun = {}
    filters = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "object":
                key = (int(parts[1]), int(parts[2]))
                if parts[3] == "hard":
                    targets[key].append((float(parts[4]), float(parts[5])))
                elif parts[3] == "sun":
                    sun[key] = float(parts[5])
            elif parts[0] == "apb" and int(parts[2], 16) == REG_FILTER:
                filters.append(int(parts[3], 16))
    if not filters:
        raise ScoreError(f"{path}: FILTER was never written")
    prom_k = ((filters[-1] >> 16) & 0xFF) / 16.0
    return targets, sun, prom_k


def target_outcomes(run_dir):
    """(frame, pixel, bin, SNR, kept, echo bins) of every hard target, and the record rows."""
    targets, sun, prom_k = read_scene(os.path.join(run_dir, "scene.txt"))
    rows, records = kgs.read_records(os.path.join(run_dir, "records.txt"))
    if not targets:
        raise ScoreError(f"{run_dir}: no hard targets in the scene")
    outcomes = []
    for key in sorted(targets):
        frame, pixel = key
        if key not in records:
            raise ScoreError(f"{run_dir}: no record for frame {frame} pixel {pixel}")
        status, echoes = records[key]
        if status["OVERRUN"]:
            raise ScoreError(f"{run_dir}: frame {frame} was dropped by overrun")
        bins = [echo["BIN"] for echo in echoes]
        for position, amplitude in targets[key]:
            kept = any(abs(b + kws.FILTER_LAG - position) <= MATCH_BINS for b in bins)
            outcomes.append((frame, pixel, position, peak_snr(amplitude, sun.get(key, 0.0)),
                             kept, bins))
    return outcomes, rows, prom_k


def share(count, total):
    return count / total if total else float("nan")


def score_weather(run_dirs, say, misses, judged=True):
    """Fog, rain and hard-target figures as the core's weather score takes them.

    The core's score counts only the echo finder's candidates, so the hard targets of the plant
    with a reported echo are printed beside them.
    """
    outcomes = []
    counts = defaultdict(int)
    notes = []
    kinds = set()
    pixels = 0
    plant_kept = 0
    plant_total = 0
    for run_dir in run_dirs:
        try:
            scene, count = kws.score_pair(os.path.join(run_dir, "top_scene.txt"),
                                          os.path.join(run_dir, "records.txt"), outcomes,
                                          counts, notes, kinds)
        except RuntimeError as err:
            raise ScoreError(str(err)) from err
        targets, _, prom_k = target_outcomes(run_dir)
        pixels += count
        say(f"  {run_dir}: seed {scene.seed}, PROM_K {prom_k:.1f}, {count} weather pixels")
        plant_total += len(targets)
        plant_kept += sum(1 for target in targets if target[4])
    for note in notes:
        say(f"  NOTE {note}")
    failed = False
    missed = False
    unformed = set()
    found = {label: sum(1 for o in outcomes if o.label == label) for label in ("fog", "rain", "hard")}
    if judged:
        failed = pixels < MIN_WEATHER_PIXELS
        say(f"  weather pixels: {pixels} (at least {MIN_WEATHER_PIXELS}) "
            f"{'FAIL (too few pixels)' if failed else 'ok'}")
    figures = (("fog", "fog-only echoes", "suppressed", MIN_FOG),
               ("rain", "rain-only echoes", "suppressed", MIN_RAIN),
               ("hard", "hard-target echoes", "kept", MIN_HARD))
    for label, name, state, target in figures:
        group = [o for o in outcomes if o.label == label]
        hits = sum(1 for o in group if o.result == state)
        if not group:
            # A kind that the plant put in the scenes must give echoes. Whether the scenes test
            # nothing or the setting hides that kind is decided against the PROM_K 3.0 runs.
            if judged and label in kinds:
                unformed.add(label)
            say(f"  {name} {state}: no such echo among the candidates".rstrip())
            continue
        value = hits / len(group)
        verdict = ("ok" if value >= target else "MISSED") if judged else ""
        missed |= judged and value < target
        say(f"  {name} {state}: {hits} of {len(group)} = {value:.2%}"
            + (f" (at least {target:.0%}) {verdict}" if judged else ""))
        if judged:
            for o in group:
                if o.result != state:
                    misses.append(f"weather {kws.describe(o)} {label} {o.result}: {o.reason}")
    first_rain = [o for o in outcomes if o.label == "rain (first frame)"]
    noise = [o for o in outcomes if o.label == "noise"]
    say(f"  not scored: {len(first_rain)} rain echoes of frames without a previous frame, "
        f"{len(noise)} noise echoes matching no truth object")
    say(f"  hard targets of the plant with an echo reported within two bins: {plant_kept} of "
        f"{plant_total} = {share(plant_kept, plant_total):.2%} (printed, not judged)")
    return failed, missed, unformed, found


def score_ranging(run_dirs, say, misses):
    """Targets kept and range error against the floating-point model."""
    failed = False
    kept = 0
    total = 0
    lowest = float("inf")
    errors = []
    for run_dir in run_dirs:
        outcomes, rows, prom_k = target_outcomes(run_dir)
        say(f"  {run_dir}: PROM_K {prom_k:.1f}, {len(outcomes)} targets")
        for frame, pixel, position, snr, hit, bins in outcomes:
            total += 1
            kept += int(hit)
            lowest = min(lowest, snr)
            if not hit:
                misses.append(f"ranging {run_dir} frame {frame} pixel {pixel}: target at "
                              f"{position:.2f} (peak SNR {snr:.1f}) lost, echoes at {bins}")
        errors += kgs.range_errors(run_dir, rows)
    if lowest < MIN_RANGING_SNR - 0.05:
        say(f"  a target has peak SNR {lowest:.1f}, below {MIN_RANGING_SNR:g} FAIL")
        failed = True
    value = share(kept, total)
    missed = not value >= MIN_HARD
    say(f"  hard targets kept: {kept} of {total} = {value:.2%} (at least {MIN_HARD:.0%}), lowest "
        f"peak SNR {lowest:.1f} {'MISSED' if missed else 'ok'}")
    if errors:
        rms = kl_float.rms(errors)
        verdict = "ok" if rms <= RMS_LIMIT else "MISSED"
        missed |= rms > RMS_LIMIT
        say(f"  range error against the floating-point model: RMS {rms:.4f} bin, max "
            f"{max(abs(e) for e in errors):.4f} bin over {len(errors)} hard or protected echoes "
            f"(at most {RMS_LIMIT} bin) {verdict}")
    else:
        say("  range error against the floating-point model: no hard or protected echoes FAIL")
        failed = True
    return failed, missed


def score_sweep(run_dirs, say):
    """Share of pixels whose target is kept, per PROM_K and peak-SNR level (printed only)."""
    levels = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    for run_dir in run_dirs:
        outcomes, _, prom_k = target_outcomes(run_dir)
        for _, _, _, snr, hit, _ in outcomes:
            level = round(snr / SWEEP_STEP) * SWEEP_STEP
            levels[prom_k][level][0] += int(hit)
            levels[prom_k][level][1] += 1
    if not levels:
        say("  no pixels scored FAIL")
        return True
    for prom_k in sorted(levels):
        table = levels[prom_k]
        cells = [f"{level:g}: {hits}/{count}" for level, (hits, count) in sorted(table.items())]
        say(f"  PROM_K {prom_k:.1f}, targets kept per peak SNR: " + ", ".join(cells))
        weakest = None
        for level in sorted(table, reverse=True):
            hits, count = table[level]
            if hits < SWEEP_KEPT * count:
                break
            weakest = level
        if weakest is None:
            say(f"  PROM_K {prom_k:.1f}: kept in fewer than {SWEEP_KEPT:.0%} of pixels at every "
                f"level up to {max(table):g}")
        else:
            count = table[weakest][1]
            say(f"  PROM_K {prom_k:.1f}: weakest peak SNR with targets kept in at least "
                f"{SWEEP_KEPT:.0%} of pixels, at it and every level above: {weakest:g} "
                f"({count} pixels a level)")
    return False


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--weather", action="append", default=[], help="run folder, weather")
    parser.add_argument("--weather-k3", action="append", default=[],
                        help="run folder, the same weather scenes at PROM_K 3.0")
    parser.add_argument("--ranging", action="append", default=[], help="run folder, ranging")
    parser.add_argument("--sweep", action="append", default=[], help="run folder, SNR sweep")
    parser.add_argument("--report", help="full text with every miss")
    parser.add_argument("--max-misses", type=int, default=30, help="misses printed")
    args = parser.parse_args(argv)
    if not args.weather or not args.ranging:
        parser.error("give weather and ranging runs")

    lines = []
    say = lines.append
    misses = []
    say("Core in coded operation behind the correlator, at the chained bench's system settings.")
    try:
        say("Weather scenes of the core's weather test:")
        weather_failed, weather_missed, unformed, _ = score_weather(args.weather, say, misses)
        found_k3 = {}
        if args.weather_k3:
            say("The same weather scenes at PROM_K 3.0 (printed, not judged):")
            _, _, _, found_k3 = score_weather(args.weather_k3, say, misses, judged=False)
        # A judged figure with no echo of its kind is a miss when the same scenes give such echoes
        # at PROM_K 3.0, since the setting then hides them from the classifier, and otherwise the
        # scenes test nothing.
        for label in sorted(unformed):
            if found_k3.get(label, 0) > 0:
                weather_missed = True
                say(f"  {label}-only figure MISSED: not formed, no {label} echo reaches the "
                    f"classifier, while the same scenes give {found_k3[label]} at PROM_K 3.0")
                misses.append(f"weather {label}: figure not formed at the judged setting")
            else:
                weather_failed = True
                say(f"  {label}-only figure FAIL (the scenes test nothing)")
        say("Ranging scenes of the core's ranging test (peak SNR 10 or more):")
        ranging_failed, ranging_missed = score_ranging(args.ranging, say, misses)
        sweep_failed = False
        if args.sweep:
            say("Hard targets by peak SNR, one level per pixel (printed, not judged):")
            sweep_failed = score_sweep(args.sweep, say)
    except (kl_check.InputError, OSError, ValueError, ScoreError) as err:
        print("\n".join(lines))
        print(f"FAIL {err}")
        return 1

    failed = weather_failed or ranging_failed or sweep_failed
    missed = weather_missed or ranging_missed
    verdict = "FAIL" if failed else "MISSED" if missed else "PASS"
    summary_end = len(lines)
    say(f"Misses ({len(misses)}):")
    lines.extend(f"  {text}" for text in misses)
    shown = lines[:summary_end + 1 + args.max_misses]
    if len(misses) > args.max_misses:
        shown.append(f"  ... {len(misses) - args.max_misses} further misses"
                     + (f" in {args.report}" if args.report else ""))
    shown.append(verdict)
    lines.append(verdict)
    sys.stdout.write("\n".join(shown) + "\n")
    if args.report:
        with open(args.report, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    # A missed target (3) is told apart from a score that could not run or tests nothing (1)
    return 1 if failed else 3 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
