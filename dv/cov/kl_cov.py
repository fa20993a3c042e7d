#!/usr/bin/env python3
"""Merge the runs' Verilator coverage, score each block's lines and branches against the target
and check the test plan's cover points."""

import argparse
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

HEADER = "# SystemC::Coverage-3\n"
EXCLUDED_DIRS = ("rtl/chk/", "rtl/mem/sim/")
CHECKER_DIR = "rtl/chk/"
POINT_NAME = re.compile(r"``(c_[a-z0-9_]+)``")
# ``c_name_0`` to ``c_name_15`` names every point of the numbered family
POINT_RANGE = re.compile(r"``(c_[a-z0-9_]*?)([0-9]+)`` to ``\1([0-9]+)``")
UNREACHABLE_TITLE = "Unreachable cover points"
USABLE = ("PASS", "KNOWN")
SHOWN_GAPS = 15


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", type=Path, help="run directories")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--block", action="append", required=True, metavar="NAME=FILELIST",
                        help="a block scored on its own, from the files its list names")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--start-file", type=Path)
    parser.add_argument("--plan", type=Path, required=True, help="test plan naming the cover points")
    return parser.parse_args()


def tool(args, what):
    result = subprocess.run(args, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"kl_cov: {what} failed\n{result.stdout}{result.stderr}")


# Run inputs
def check_runs(runs):
    usable, problems, known = [], [], []
    for run in runs:
        status = run / "status"
        data = run / "coverage.dat"
        if not status.is_file():
            problems.append(f"{run.name}: no status, its model failed to build or it did not end")
            continue
        verdict = status.read_text().strip()
        if verdict not in USABLE:
            problems.append(f"{run.name}: {verdict} (see {run}/sim.log)")
            continue
        if not data.is_file() or data.stat().st_size == 0:
            problems.append(f"{run.name}: passed but wrote no coverage data")
            continue
        if verdict == "KNOWN":
            known.append(run.name)
        usable.append(data)
    return usable, problems, known


# Coverage data
def split_key(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            points.append((key, split_key(key), int(count)))
    return points


def is_rtl(name):
    return name.startswith("rtl/") and not name.startswith(EXCLUDED_DIRS)


def line_set(fields):
    spec = fields.get("S")
    if not spec:
        return {int(fields["l"])}
    lines = set()
    for part in spec.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def is_branch(fields):
    # Verilator types a two-way if as branch, and each arm of an if-else chain or case as line
    return fields.get("t") == "branch" or fields.get("o", "block") != "block"


# Units from the file lists: the list that names a file, or its folder for the block's own list
def unit_map(filelist, root_list=None, units=None):
    units = {} if units is None else units
    root_list = root_list or filelist
    for raw in filelist.read_text().split():
        if raw.startswith("-f"):
            continue
        if raw.endswith(".f"):
            unit_map(Path(raw), root_list, units)
        elif raw.endswith(".sv"):
            if filelist == root_list:
                folder = Path(raw).parent.name
                units.setdefault(raw, "top" if folder == "rtl" else folder)
            else:
                units.setdefault(raw, filelist.stem)
    return units


def read_blocks(specs):
    blocks, owner, units = [], {}, {}
    for spec in specs:
        name, _, filelist = spec.partition("=")
        if not name or not filelist:
            sys.exit(f"kl_cov: block {spec!r} is not NAME=FILELIST")
        blocks.append(name)
        for source, unit in unit_map(Path(filelist)).items():
            owner.setdefault(source, name)
            units.setdefault(source, unit)
    return blocks, owner, units


def is_declarations(name):
    # Interfaces and packages hold no statements that Verilator counts
    return name.endswith(("_if.sv", "_pkg.sv"))


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"kl_cov: {path}:{number}: need a file, a line or range, and a reason")
        lines, _, arm = parts[1].partition("/")
        first, _, last = lines.partition("-")
        exclusions.append((parts[0], int(first), int(last or first), arm, parts[2], number))
    return exclusions


def gaps(lines, uncovered):
    # Runs of uncovered code lines, bridging lines that carry no code
    ranges = []
    code = sorted(lines)
    for index, line in enumerate(code):
        if line not in uncovered:
            continue
        if ranges and ranges[-1][2] == index - 1:
            ranges[-1][1] = line
            ranges[-1][2] = index
            ranges[-1][3] += 1
        else:
            ranges.append([line, line, index, 1])
    return [(first, last, count) for first, last, _, count in ranges]


# Cover points: every ``c_name`` in the plan, and those its unreachable section waives
def read_plan(path):
    lines = path.read_text(encoding="utf-8").splitlines()
    named = []
    for text in lines:
        found = []
        for match in POINT_NAME.finditer(text):
            found.append((match.start(), [match.group(1)]))
        for match in POINT_RANGE.finditer(text):
            stem, first, last = match.group(1), int(match.group(2)), int(match.group(3))
            found.append((match.start(), [f"{stem}{number}" for number in range(first, last + 1)]))
        for _, names in sorted(found):
            for name in names:
                if name not in named:
                    named.append(name)
    waived, errors = {}, []
    inside = False
    for index, text in enumerate(lines):
        underline = index + 1 < len(lines) and re.fullmatch(r"([=~^-])\1{3,}", lines[index + 1])
        if underline:
            inside = text.strip() == UNREACHABLE_TITLE
            continue
        row = re.match(r"\s*\*\s+-\s+``(c_[a-z0-9_]+)``\s*$", text) if inside else None
        if not row:
            continue
        reason = re.match(r"\s+-\s+(\S.*)", lines[index + 1]) if index + 1 < len(lines) else None
        if reason:
            waived[row.group(1)] = reason.group(1)
        else:
            errors.append(f"{row.group(1)} is listed as unreachable without a reason")
    if not named:
        errors.append(f"{path} names no cover point")
    return named, waived, errors


def cover_points(points):
    # Verilator names a cover property by its label in the o field, summed over instances
    counts, files, errors = defaultdict(int), {}, []
    for _, fields, count in points:
        if fields.get("t") != "user" or not fields.get("f", "").startswith(CHECKER_DIR):
            continue
        name = fields.get("o", "")
        if files.setdefault(name, fields["f"]) != fields["f"]:
            errors.append(f"{name} is declared in {files[name]} and {fields['f']}")
        counts[name] += count
    return counts, errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    if total == 0:
        return f"{'-':>11} {'-':>6}"
    return f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%"


def main():
    args = parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    report = []

    def say(text=""):
        report.append(text)
        print(text)

    data, problems, known = check_runs(args.runs)
    if not data:
        for problem in problems:
            print(f"kl_cov: missing input {problem}")
        sys.exit("kl_cov: no coverage data to merge")

    # Merge every run, then keep the RTL points for annotation and scoring
    merged = args.out / "merged.dat"
    tool([args.verilator_coverage, "--write", str(merged)] + [str(path) for path in data], "merge")
    all_points = read_points(merged)
    rtl_points = [point for point in all_points if is_rtl(point[1].get("f", ""))]
    rtl_dat = args.out / "rtl.dat"
    with open(rtl_dat, "w", encoding="latin-1") as handle:
        handle.write(HEADER)
        for key, _, count in rtl_points:
            handle.write(f"C '{key}' {count}\n")
    annotated = args.out / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    tool([args.verilator_coverage, "--annotate", str(annotated), "--annotate-all",
          "--annotate-min", "1", str(rtl_dat)], "annotation")
    tool([args.verilator_coverage, "--write-info", str(args.out / "rtl.info"), str(rtl_dat)],
         "lcov export")

    # One point per source location, summed over instances and builds
    hits = defaultdict(int)
    spans = {}
    for _, fields, count in rtl_points:
        location = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("t", ""),
                    fields.get("o", ""))
        hits[location] += count
        spans[location] = (line_set(fields), is_branch(fields))

    exclusions = read_exclusions(args.exclusions)
    # A range drops its lines and points, a range with an arm (42/cond_then) only those arms
    excluded_lines = defaultdict(set)
    excluded = set()
    exclusion_errors = []
    for name, first, last, arm, _, number in exclusions:
        inside = [loc for loc in hits if loc[0] == name and first <= loc[1] <= last
                  and arm in ("", loc[4])]
        where = f"{name}:{first}-{last}" + (f" {arm}" if arm else "")
        if not inside:
            exclusion_errors.append(f"exclusions line {number}: no coverage point in {where},"
                                    " the code has moved or no run reached the file")
        elif any(hits[loc] for loc in inside):
            exclusion_errors.append(f"exclusions line {number}: {where} is reached by a test and"
                                    " may not be excluded")
        excluded.update(inside)
        if not arm:
            excluded_lines[name].update(range(first, last + 1))

    line_hits = defaultdict(lambda: defaultdict(int))
    branch_tally = defaultdict(lambda: [0, 0])
    uncovered_branches = defaultdict(list)
    excluded_points = 0
    for location, count in hits.items():
        name, line = location[0], location[1]
        lines, branch = spans[location]
        if location in excluded:
            excluded_points += 1
            continue
        for number in lines - excluded_lines[name]:
            line_hits[name][number] += count
        if branch:
            branch_tally[name][1] += 1
            if count:
                branch_tally[name][0] += 1
            else:
                uncovered_branches[name].append((line, location[2], location[4]))

    # A file that no block's list names counts with the first block
    blocks, owner, units = read_blocks(args.block)

    def block_of(name):
        return owner.get(name, blocks[0])

    files = sorted(set(line_hits) | set(branch_tally),
                   key=lambda name: (blocks.index(block_of(name)),
                                     units.get(name, Path(name).parent.name), name))
    silent = sorted(name for name in owner if is_rtl(name) and name not in files
                    and not is_declarations(name))

    # Per file, per unit and per block
    unit_rows = {block: defaultdict(lambda: [0, 0, 0, 0]) for block in blocks}
    width = max([len(name) for name in files] + [4])
    say(f"{'block':<9} {'unit':<8} {'file':<{width}} {'lines':>18} {'branches':>18}")
    for name in files:
        unit = units.get(name, Path(name).parent.name)
        line_total = len(line_hits[name])
        line_hit = sum(1 for count in line_hits[name].values() if count)
        branch_hit, branch_total = branch_tally[name]
        row = unit_rows[block_of(name)][unit]
        row[0] += line_hit
        row[1] += line_total
        row[2] += branch_hit
        row[3] += branch_total
        say(f"{block_of(name):<9} {unit:<8} {name:<{width}} {cell(line_hit, line_total)} "
            f"{cell(branch_hit, branch_total)}")
    say()
    say(f"{'block':<9} {'unit':<8} {'lines':>18} {'branches':>18}")
    block_totals = {}
    for block in blocks:
        totals = [0, 0, 0, 0]
        for unit in sorted(unit_rows[block]):
            row = unit_rows[block][unit]
            totals = [total + value for total, value in zip(totals, row)]
            say(f"{block:<9} {unit:<8} {cell(row[0], row[1])} {cell(row[2], row[3])}")
        say(f"{block:<9} {'total':<8} {cell(totals[0], totals[1])} {cell(totals[2], totals[3])}")
        block_totals[block] = totals

    # Uncovered ranges, largest first
    listing = []
    for name in files:
        dead = {line for line, count in line_hits[name].items() if not count}
        for first, last, count in gaps(line_hits[name], dead):
            listing.append((count, name, first, last))
    listing.sort(key=lambda item: (-item[0], item[1], item[2]))
    with open(args.out / "uncovered.txt", "w", encoding="utf-8") as handle:
        handle.write("# uncovered line ranges (code lines, file:first-last)\n")
        for count, name, first, last in listing:
            handle.write(f"{count:4} {name}:{first}-{last}\n")
        handle.write("# uncovered branches (file:line:column arm)\n")
        for name in sorted(uncovered_branches):
            for line, column, arm in sorted(uncovered_branches[name]):
                handle.write(f"{name}:{line}:{column} {arm}\n")
    say()
    say(f"largest uncovered line ranges (every range and arm is in {args.out}/uncovered.txt):")
    for count, name, first, last in listing[:SHOWN_GAPS]:
        say(f"  {count:4} lines  {name}:{first}-{last}")
    branches_left = sum(len(arms) for arms in uncovered_branches.values())
    say(f"uncovered branches: {branches_left}")
    for name in sorted(uncovered_branches, key=lambda item: -len(uncovered_branches[item])):
        arms = sorted(uncovered_branches[name])
        say(f"  {len(arms):4} arms   {name}: "
            + ", ".join(f"{line} {arm}" for line, _, arm in arms))

    # Cover points against the plan
    named, waived, cover_errors = read_plan(args.plan)
    counts, declared_errors = cover_points(all_points)
    cover_errors += declared_errors
    missed = []
    say()
    say(f"cover points named in the plan: {len(named)}")
    for name in named:
        if name not in counts:
            cover_errors.append(f"{name} is named in the plan but has no data, it is not declared"
                                " or no run built its checker")
        elif counts[name] and name in waived:
            cover_errors.append(f"{name} is listed as unreachable but was hit {counts[name]} times")
        elif not counts[name] and name in waived:
            say(f"  {name:<26} unreachable: {waived[name]}")
        elif not counts[name]:
            missed.append(name)
        else:
            say(f"  {name:<26} {counts[name]:>10}")
    for name in missed:
        say(f"  {name:<26} {'not hit':>10}")
    for name in sorted(set(counts) - set(named)):
        cover_errors.append(f"{name} is declared in {CHECKER_DIR} but the plan does not name it")
    for name in sorted(set(waived) - set(named)):
        cover_errors.append(f"{name} is waived but not named in the plan")
    hit_points = sum(1 for name in named if counts.get(name))
    say(f"cover points: {hit_points} of {len(named)} hit, {len(set(waived) & set(named))}"
        f" unreachable, {len(missed)} missed")
    for error in cover_errors:
        say(f"cover point error: {error}")

    say()
    say(f"runs merged: {len(data)}, known failures among them: {len(known)}"
        + (f" ({' '.join(sorted(known))})" if known else ""))
    say(f"exclusions: {len(exclusions)} ranges, {excluded_points} coverage points")
    for name in silent:
        say(f"note: {name} has no coverage point in the merged runs")
    for problem in problems:
        say(f"missing input: {problem}")
    for error in exclusion_errors:
        say(f"exclusion error: {error}")
    if args.start_file and args.start_file.is_file():
        elapsed = time.time() - int(args.start_file.read_text().strip())
        say(f"run time: {elapsed / 60:.1f} min")

    # Each block against the target on its own. A block with no coverage point has no data.
    met = True
    for block in blocks:
        totals = block_totals[block]
        if totals[1] == 0:
            met = False
            say(f"coverage of {block}: no data, target {args.target:g}%: missed")
            continue
        line_pct = percent(totals[0], totals[1])
        branch_pct = percent(totals[2], totals[3])
        block_met = line_pct >= args.target and branch_pct >= args.target
        met = met and block_met
        say(f"coverage of {block}: lines {line_pct:.1f}% ({totals[0]}/{totals[1]}), branches "
            f"{branch_pct:.1f}% ({totals[2]}/{totals[3]}), target {args.target:g}%: "
            + ("met" if block_met else "missed"))
    covered = not missed and not cover_errors
    ok = met and covered and not problems and not exclusion_errors
    verdict = "met" if met else "missed"
    if met and not covered:
        verdict = "met, but cover points are missed or wrong"
    elif not ok and met:
        verdict = "met, but inputs are missing or exclusions are wrong"
    say(f"coverage, {args.target:g}% in every block: {verdict}")
    (args.out / "report.txt").write_text("\n".join(report) + "\n", encoding="utf-8")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
