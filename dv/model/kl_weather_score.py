#!/usr/bin/env python3
"""Weather score: fog and rain echoes suppressed and hard-target echoes kept, from plant truth."""

import argparse
import os
import sys
from collections import defaultdict
from dataclasses import dataclass

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kl_check  # noqa: E402
import kl_model as km  # noqa: E402

# With the default taps y(i) is centred half a bin past bin i, and bin j holds photons from j to
# j + 1 ns, so the echo at bin i belongs to a return centred at i + 1 ns
FILTER_LAG = 1.0

# Match radii in bins, per truth kind
RADIUS = {"hard": 3.0, "rain": 4.0, "fog": 3.0}

# Labels in order of precedence: a candidate near a hard target is scored as hard even on fog,
# and a raindrop inside fog is scored as rain
PRECEDENCE = ("hard", "rain", "fog")


@dataclass
class Outcome:
    source: str
    frame: int
    pixel: int
    bin: int
    cls: int
    protected: int
    label: str
    result: str
    reason: str


def class_name(cls):
    return {km.CLASS_HARD: "hard", km.CLASS_UNCERTAIN: "uncertain",
            km.CLASS_SOFT: "soft"}.get(cls, "none")


def truth_by_frame(scene):
    """Truth objects as {frame: {pixel: [(kind, bin, amplitude)]}}, sun left out."""
    truth = defaultdict(lambda: defaultdict(list))
    for frame, pixel, kind, position, amplitude in scene.objects:
        if kind in RADIUS:
            truth[frame][pixel].append((kind, position, amplitude))
    return truth


def label(cand, objects):
    """Kind of the nearest truth object within its radius, by precedence, or 'noise'."""
    position = cand.bin + FILTER_LAG + cand.frac / 256.0
    best = {}
    for kind, centre, _ in objects:
        distance = abs(position - centre)
        if distance <= RADIUS[kind] and distance < best.get(kind, float("inf")):
            best[kind] = distance
    for kind in PRECEDENCE:
        if kind in best:
            return kind
    return "noise"


def all_candidates(frame, pixel, pileup_en):
    """Every candidate of a pixel in list order, before the list keeps the first eight."""
    kept = km.CANDS
    km.CANDS = km.BINS
    try:
        result = km.process_pixel(frame.hist()[pixel], frame.span, frame.params, pileup_en)
    finally:
        km.CANDS = kept
    return result.candidates


def weather_reason(cand, pixel, lists, prev, has_prev, prm):
    """(suppressed, reason) for one listed candidate under the fog and rain rules."""
    if cand.cls != km.CLASS_SOFT:
        return False, f"class {class_name(cand.cls)}, only soft echoes are tested"
    holders = sum(1 for cl in lists
                  if any(c.cls == km.CLASS_SOFT and abs(c.bin - cand.bin) <= 2 for c in cl))
    fog = holders >= prm.fog_k
    prev_near = has_prev and any(abs(b - cand.bin) <= 2 for b in prev[pixel])
    rain = not fog and has_prev and not prev_near
    if fog or rain:
        test = "fog" if fog else "rain"
        if cand.protected:
            return False, f"{test} but protected (width {cand.width}, peak {cand.peak / 16:.2f})"
        return True, f"suppressed as {test}"
    if not has_prev:
        return False, (f"fog layer in {holders} of {prm.fog_k} pixels, no previous frame "
                       f"for the rain test")
    return False, (f"fog layer in {holders} of {prm.fog_k} pixels, previous frame held a "
                   f"soft echo within two bins")


def score_frame(source, result, truth, prev, outcomes, counts, pileup_en, weather_en):
    frame = result.frame
    prm = frame.params
    lists = [px.candidates for px in result.pixels]
    for pixel in range(km.LANES):
        objects = truth.get(pixel, [])
        record = result.pixel_records[pixel]
        reported = [echo.cand for echo in record.echoes]
        suppressed = 0
        listed = lists[pixel]
        found = all_candidates(frame, pixel, pileup_en)
        if [c.bin for c in found[:km.CANDS]] != [c.bin for c in listed]:
            raise RuntimeError(f"frame {frame.number} pixel {pixel}: candidate search disagrees "
                               f"with the model's list")
        for rank, cand in enumerate(listed + found[km.CANDS:]):
            kind = label(cand, objects)
            if rank >= km.CANDS:
                if kind == "hard":
                    outcomes.append(Outcome(source, frame.number, pixel, cand.bin, cand.cls,
                                            cand.protected, kind, "lost",
                                            "ranked below the eighth candidate"))
                else:
                    counts["unlisted " + kind] += 1
                continue
            if weather_en:
                is_suppressed, reason = weather_reason(cand, pixel, lists, prev, result.has_prev,
                                                       prm)
            else:
                is_suppressed = cand.cls == km.CLASS_SOFT and not cand.protected
                reason = "soft, weather tests left out of the build"
            suppressed += int(is_suppressed)
            if is_suppressed:
                state = "suppressed"
            elif any(cand is echo for echo in reported):
                state = "kept"
            else:
                state = "lost"
                reason = f"{reason}; survived, but no free echo slot (overflow)"
            outcomes.append(Outcome(source, frame.number, pixel, cand.bin, cand.cls,
                                    cand.protected, kind, state, reason))
        if suppressed != record.suppressed:
            raise RuntimeError(f"frame {frame.number} pixel {pixel}: {suppressed} candidates "
                               f"meet the suppression rules, the model suppressed "
                               f"{record.suppressed}")


def dropped_frames(segment, rows):
    """Frames whose records carry OVERRUN in most pixels, as the checker decides."""
    overrun = defaultdict(int)
    beats = [row[1] for row in rows]
    for start in range(0, len(beats) - len(beats) % 5, 5):
        status = beats[start]
        overrun[status & 0xFFFF] += (status >> 52) & 1
    return {f.seq for f in segment.frames if overrun.get(f.number, 0) * 2 > km.LANES}


def record_frames(rows):
    """Record beats per frame number, as lists of five-beat records."""
    frames = defaultdict(list)
    beats = [row[1] for row in rows]
    for start in range(0, len(beats) - len(beats) % 5, 5):
        frames[beats[start] & 0xFFFF].append(beats[start:start + 5])
    return frames


def score_pair(scene_path, records_path, outcomes, counts, notes, kinds):
    scene = km.parse_scene(scene_path)
    source = f"seed {scene.seed}"
    rows = kl_check.read_lines(records_path, "rec", "dxd")
    segments = km.run_scene(scene)
    if len(segments) != 1:
        raise RuntimeError(f"{scene_path}: {len(segments)} reset segments, the score takes one")
    segment = segments[0]
    truth = truth_by_frame(scene)
    seen = record_frames(rows)
    weather_pixels = 0
    prev_bins = [[] for _ in range(km.LANES)]
    for result in km.process_segment(segment, scene, dropped_frames(segment, rows)):
        frame = result.frame
        if result.dropped:
            notes.append(f"{scene_path}: frame {frame.number} dropped by overrun, not scored")
            continue
        expected = result.records
        if seen.get(frame.number) != expected:
            raise RuntimeError(f"{scene_path}: records of frame {frame.number} differ from the "
                               f"model or are missing, run the checker")
        frame_truth = truth.get(frame.number, {})
        for pixel in range(km.LANES):
            pixel_kinds = {kind for kind, _, _ in frame_truth.get(pixel, [])}
            kinds.update(pixel_kinds)
            weather_pixels += int(bool(pixel_kinds & {"fog", "rain"}))
        if result.has_prev:
            prev = prev_bins
        else:
            prev = [[] for _ in range(km.LANES)]
        start = len(outcomes)
        score_frame(source, result, frame_truth, prev, outcomes, counts, scene.pileup_en,
                    scene.weather_en)
        if not result.has_prev:
            for item in outcomes[start:]:
                if item.label == "rain":
                    item.label = "rain (first frame)"
        prev_bins = [[c.bin for c in px.candidates if c.cls == km.CLASS_SOFT]
                     for px in result.pixels]
    return scene, weather_pixels


def describe(o):
    protected = " protected" if o.protected else ""
    return f"{o.source} frame {o.frame} pixel {o.pixel} bin {o.bin} {class_name(o.cls)}{protected}"


def fraction(items, state):
    if not items:
        return None
    return sum(1 for item in items if item.result == state) / len(items)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scene", action="append", required=True)
    parser.add_argument("--records", action="append", required=True)
    parser.add_argument("--min-fog", type=float, default=0.95)
    parser.add_argument("--min-rain", type=float, default=0.95)
    parser.add_argument("--min-hard", type=float, default=0.99)
    args = parser.parse_args(argv)
    if len(args.scene) != len(args.records):
        parser.error("give one --records per --scene")

    outcomes = []
    counts = defaultdict(int)
    notes = []
    kinds = set()
    total_pixels = 0
    try:
        for scene_path, records_path in zip(args.scene, args.records):
            start = len(outcomes)
            scene, pixels = score_pair(scene_path, records_path, outcomes, counts, notes,
                                       kinds)
            total_pixels += pixels
            part = outcomes[start:]
            print(f"{scene_path}: test {scene.test} seed {scene.seed}, {pixels} weather pixels, "
                  f"{len(part)} echoes")
    except (kl_check.InputError, OSError, RuntimeError, ValueError) as err:
        print(f"FAIL {err}")
        return 1

    for note in notes:
        print(f"NOTE {note}")
    print("Echoes are the candidates of the reference model's lists; a fog or rain return that "
          "the echo finder never made a candidate is not an echo and is not counted.")
    for kind in ("fog", "rain", "noise"):
        if counts["unlisted " + kind]:
            print(f"{counts['unlisted ' + kind]} {kind} candidate(s) ranked below the eighth, "
                  f"not counted")

    groups = {
        "fog": [o for o in outcomes if o.label == "fog"],
        "rain": [o for o in outcomes if o.label == "rain"],
        "hard": [o for o in outcomes if o.label == "hard"],
    }
    first_rain = [o for o in outcomes if o.label == "rain (first frame)"]
    noise = [o for o in outcomes if o.label == "noise"]
    figures = {
        "fog": (fraction(groups["fog"], "suppressed"), args.min_fog, "suppressed"),
        "rain": (fraction(groups["rain"], "suppressed"), args.min_rain, "suppressed"),
        "hard": (fraction(groups["hard"], "kept"), args.min_hard, "kept"),
    }
    names = {"fog": "fog-only echoes", "rain": "rain-only echoes", "hard": "hard-target echoes"}

    failed = False
    print(f"weather pixels: {total_pixels}")
    for kind, (value, target, state) in figures.items():
        items = groups[kind]
        hits = sum(1 for o in items if o.result == state)
        if value is None:
            # A kind that the plant put in the scene must give echoes to score
            verdict = "FAIL" if kind in kinds else "no such objects in the scenes"
            failed |= kind in kinds
            print(f"{names[kind]} {state}: none scored (target {target:.2%}) {verdict}")
            continue
        verdict = "ok" if value >= target else "BELOW TARGET"
        failed |= value < target
        print(f"{names[kind]} {state}: {hits} of {len(items)} = {value:.2%} "
              f"(target {target:.2%}) {verdict}")
    if all(value is None for value, _, _ in figures.values()):
        print("FAIL nothing was scored")
        failed = True

    print("Misses (scene, frame, pixel, bin, class, truth, outcome: reason):")
    for kind, (_, _, state) in figures.items():
        for o in groups[kind]:
            if o.result != state:
                print(f"  {describe(o)} {kind} {o.result}: {o.reason}")
    if first_rain:
        kept = sum(1 for o in first_rain if o.result != "suppressed")
        print(f"Rain echoes in frames without a previous frame, not scored because the rain test "
              f"needs one: {len(first_rain)} ({kept} not suppressed)")
    if noise:
        print(f"Noise echoes, matching no truth object: {len(noise)}")
        for o in noise:
            print(f"  {describe(o)} {o.result}: {o.reason}")
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
