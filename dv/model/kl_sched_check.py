#!/usr/bin/env python3
"""Compare kl_sched's logged outputs and APB responses with the reference model."""

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kl_sched_model as sm  # noqa: E402

MAX_CASES = 200
CORNER_HEADER = "corner cases met, with their counts:"


def check_file(path):
    """(report lines, summary line, failed) for one scene file."""
    name = "kl_sched"
    if not os.path.isfile(path):
        return [], f"{name}: FAIL scene file {path} is missing", True
    try:
        scene = sm.parse(path)
    except sm.SceneError as err:
        return [f"FAIL {err}"], f"{name}: FAIL {err}", True
    started = time.time()
    try:
        result = sm.run(scene)
    except sm.SceneError as err:
        return [f"FAIL {err}"], f"{name}: FAIL {err}", True
    bad, counts = sm.check(scene, result)
    if result.stopped:
        bad.append(f"model stopped after edge {result.last_edge}: {result.stopped}")
    if not scene.outs:
        bad.append("the scene has no out record")
    lines = [f"scene {path}: test {scene.cfg.get('test', '-')} seed {scene.cfg.get('seed', '-')}, "
             f"end at edge {scene.end}",
             f"model: {sm.summary(result)} ({time.time() - started:.1f} s)",
             f"logged: {len(scene.outs)} out records, {len(scene.accesses)} APB accesses, "
             f"{len(scene.inputs)} input records"]
    if counts["unchecked"]:
        lines.append(f"note: {counts['unchecked']} reads of table entries never written, "
                     f"only their pslverr checked")
    for text in bad[:MAX_CASES]:
        lines.append(f"MISMATCH {text}")
    if len(bad) > MAX_CASES:
        lines.append(f"... {len(bad) - MAX_CASES} more")
    figures = (f"{counts['strobes']:,} strobes, {counts['outputs']:,} outputs, "
               f"{counts['reads']:,} reads checked")
    if bad:
        summary = f"{name}: FAIL {len(bad):,} mismatches; {figures}"
    else:
        summary = f"{name}: {figures}"
    lines.append(CORNER_HEADER)
    lines.extend(f"  {result.corners[name]:6d} {name}" for name in sm.CORNERS)
    lines.append(summary)
    return lines, summary, bool(bad)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scene", required=True)
    parser.add_argument("--report", help="full text, by default check.txt beside the scene")
    args = parser.parse_args(argv)
    lines, summary, failed = check_file(args.scene)
    report = args.report or os.path.join(os.path.dirname(os.path.abspath(args.scene)),
                                         "check.txt")
    if lines:
        with open(report, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    shown = lines[:lines.index(CORNER_HEADER)] if CORNER_HEADER in lines else lines[:-1]
    for line in shown[:40]:
        print(line)
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
