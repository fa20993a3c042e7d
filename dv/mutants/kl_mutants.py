#!/usr/bin/env python3
"""One-line RTL faults: draw rows into mutants.csv, then run each on a copy against its test."""

import argparse, csv, hashlib, os, random, re, shutil, signal, subprocess, sys, tempfile, time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE, BUILD = ROOT / "dv/mutants/mutants.csv", ROOT / "build/mutants"
SEED, WAIVERS_MAX = 4099, 2
UNITS = ["ingest", "hist", "frame", "engine", "weather", "record", "regs", "mem"]
# The correlator's units are its module files, each drawn on its own and built with kl_xcorr on top
XC_UNITS = ["xc_seq", "xc_lane", "xc_monitor", "xc_regs", "xcorr"]
GROUPS = {"kl_top": dict(units=UNITS, rows={"control": 15, "data": 15},
                         builds=[["--top", "kl_top", "-f", "rtl/mem/sim/sim.f", "-f", "rtl/kl.f"],
                                 ["--top", "kl_top", "-f", "rtl/mem/sim/sim.f", "-f",
                                  "rtl/kl_minimal.f"]]),
          "kl_xcorr": dict(units=XC_UNITS, rows={"control": 5, "data": 5},
                           builds=[["--top", "kl_xcorr", "-f", "rtl/xcorr/kl_xcorr.f"]])}
# No test builds these: the tests have the snapshot port, and the engine buffer is one macro tile
DEAD_BLOCKS = {"rtl/record/kl_record.sv": {"g_no_snapshot"},
               "rtl/mem/kl_ram_1rw.sv": {"g_flop", "g_rows"}}
FILE_TESTS = {f"rtl/engine/kl_{name}.sv": "unit-echo" for name in
              ("echo_filter", "echo_detect", "cand_list", "divider", "range", "pass2")}
FILE_TESTS |= {"rtl/engine/kl_coates.sv": "unit-coates", "rtl/mem/kl_ram_1rw.sv": "top-frames.1"}
UNIT_TESTS = {"ingest": "unit-ingest", "hist": "unit-hist", "weather": "unit-weather",
              "regs": "unit-regs", "frame": "top-frames.1", "engine": "top-frames.1",
              "record": "top-frames.1"}
UNIT_TESTS |= {unit: "xcorr-quick" for unit in XC_UNITS}

# A name is control when it has a handshake word, or no data word and a control word or one bit
HANDSHAKE = set("valid ready done start busy en enable take push pop pending active stall "
                "advance ptr state ren wen we ce".split())
DATA = set("data value sum level bin echo range mean floor product ratio log corr norm recip "
           "diff num den area prom width intensity status drops noise threshold margin root "
           "rem trial quotient remainder divisor peak base ambient factor scaled beat".split())
CONTROL = set("count index idx head tail slot first last full empty pixel frame rank clear "
              "flush free room skip run read write rd wr irq queue entry stage armed open close "
              "phase issue fetch land walk hit access writable legal".split())

# Declarations, loops, case heads, assertions, simulation code and parameter overrides
SKIP = re.compile(r"\s*(`|(logic|bit|wire|int|integer|genvar|input|output|inout|localparam|"
                  r"parameter|typedef|import|module|interface|function|task|for|foreach|default)"
                  r"\b|case|unique|always|initial|final|generate|assert|assume|cover|property|\$"
                  r"|\.[A-Z0-9_]+\s*\()|\s*(?!assign\b|else\b|return\b)\w+(::\w+)?(\s*\[[^\]]*\])*"
                  r"\s+\w+\s*[;,=\[]")
ATOM = r"[!~]?(?:[\w.'$#]+(?:\([^()]*\))?|\([^()]*\)|\{[^{}]*\})"
ARM = rf"{ATOM}(?:\s*[-+*&|^]\s*{ATOM})*"
LITERAL = r"(?<![\w'$])(\d+'[sS]?[bBoOdDhH][0-9a-fA-F_]+|'[01](?!\w)|\d+(?![\w'.]))"
SWAP = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">", "+": "-", "-": "+",
        "&&": "||", "||": "&&", "&": "|", "|": "&"}
# An operand of an AND or OR ends at the next operator that binds no tighter
DROP = "|".join(rf"\s*{operator}\s*{ATOM}(?=\s*(?:{stop}|[?:,;)\]}}]|$))" for operator, stop in (
    (r"&&", r"&&|\|\|"), (r"\|\|", r"\|\|"), (r"(?<![&|~])&(?![&=])", r"&&|\|\||[&|^]"),
    (r"(?<![&|~])\|(?![|=])", r"&&|\|\||\|(?!\|)")))

def shadow(code):
    """The code with index expressions, cast widths and the assignment's own <= blanked out."""
    text, depth = list(code), 0
    for index, char in enumerate(code):
        depth += char == "["
        text[index] = "#" if depth else char
        depth -= char == "]"
    for match in re.finditer(r"(\w+|\([^()]*\))'\(", "".join(text)):
        text[match.start():match.end() - 2] = "#" * (match.end() - 2 - match.start())
    nba = re.match(r"\s*(end\s+)?(else\s+)?[\w.]+[\s#]*<=", "".join(text))
    if nba:
        text[nba.end() - 2:nba.end()] = "##"
    return "".join(text)

def edits(code, pattern, replace, keep=lambda match: True):
    """The line changed at each match of the pattern outside the blanked parts."""
    return [code[:m.start()] + replace(m) + code[m.end():]
            for m in re.finditer(pattern, shadow(code)) if keep(m)]

def binary(code, index):
    return not code[:index].strip() or re.search(r"[\w)\]}']\s*$", code[:index]) is not None

def min_max(code, match):
    """(a < b) ? a : b gives the same value with or without equality."""
    left = re.search(r"[\w.\[\]']+\s*$", code[:match.start()])
    right = re.match(r"\s*([\w.\[\]']+)", code[match.end():])
    arms = code[match.end():].partition("?")[2]
    return bool(left and right and left.group().strip() in arms and right[1] in arms)

def plus_one(text):
    """The literal plus one, or zero where that does not fit its width."""
    sized = re.fullmatch(r"(\d+)('[sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if not sized:
        return {"'0": "'1", "'1": "'0"}.get(text) or str(int(text) + 1)
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[sized[3].lower()]
    value = (int(sized[4].replace("_", ""), base) + 1) % (1 << int(sized[1]))
    digits = format(value, {2: "b", 8: "o", 10: "d", 16: "X"}[base])
    return "".join(sized.groups()[:3]) + (digits if base == 10 else digits.zfill(len(sized[4])))

def swap(pattern, keep=lambda code, match: True):
    return lambda code: edits(code, pattern, lambda m: SWAP[m.group()],
                              lambda m: binary(code, m.start()) and keep(code, m))

def span(code, match, group):
    return code[match.start(group):match.end(group)]

OPERATORS = {
    "eq_ne": swap(r"(?<![=!<>])(==|!=)(?!=)"),
    "relation": swap(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", lambda code, m: not min_max(code, m)),
    "add_sub": swap(r"(?<![+\-])[+\-](?![+\-:=>])"),
    "and_or": swap(r"&&|\|\||(?<![&|~])[&|](?![&|=])"),
    "invert": lambda code: edits(
        code, r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?\s*)$",
        lambda m: f"{m[1]}!({span(code, m, 2)}){m[3]}",
        lambda m: m[2].count("(") == m[2].count(")")),
    "drop_not": lambda code: edits(code, r"[!~](?![=^&|])", lambda m: ""),
    "constant": lambda code: edits(code, LITERAL, lambda m: plus_one(m.group()),
                                   lambda m: not re.search(r"(\*\*|<<|>>)\s*$", code[:m.start()])),
    "drop_term": lambda code: [text for text in edits(
        code, DROP, lambda m: "", lambda m: binary(code, m.start())) if re.search(r"\w", text)],
    "ternary": lambda code: edits(
        code, rf"\?(\s*)({ARM})(\s*):(\s*)({ARM})(?=\s*[;,)}}])",
        lambda m: f"?{m[1]}{span(code, m, 5)}{m[3]}:{m[4]}{span(code, m, 2)}",
        lambda m: span(code, m, 2) != span(code, m, 5)),
}

def unit_files():
    """Each unit's RTL files, without generated files, packages and interfaces."""
    files = [(unit, path) for unit in UNITS for path in sorted(ROOT.glob(f"rtl/{unit}/*.sv"))]
    files += [(path.stem[3:], path) for path in sorted(ROOT.glob("rtl/xcorr/*.sv"))
              if path.stem[3:] in XC_UNITS]
    return [(unit, path) for unit, path in files
            if "generated" not in path.read_text()[:300].lower()
            and not re.search(r"^\s*(package|interface)\b", path.read_text(), re.M)]

def group_of(unit):
    return next(name for name, group in GROUPS.items() if unit in group["units"])

def candidates():
    """Assignments, conditions and port expressions, with reset values of control state only."""
    pool = []
    for unit, path in unit_files():
        file, blocks, ifdef = path.relative_to(ROOT).as_posix(), [], 0
        flags = set(re.findall(r"^\s*logic\s+(\w+)\s*;", path.read_text(), re.M))
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            code = re.sub(r"/\*.*?\*/", "", line.split("//")[0])
            ifdef += code.strip().startswith(("`ifdef", "`ifndef"))
            ifdef -= code.strip().startswith("`endif")
            blocks = blocks[:len(blocks) - len(re.findall(r"\bend\b", code))]
            labels = re.findall(r"\bbegin\s*:\s*(\w+)", code)
            if re.search(r"\bbegin\b", code):
                blocks.append(labels[0] if labels else "reset" if "rst_n" in code else "")
            if (ifdef or labels or "rst_n" in code or not code.strip() or SKIP.match(code)
                    or set(blocks) & DEAD_BLOCKS.get(file, set())):
                continue
            target = re.match(r"\s*(assign\s+)?(end\s+)?(else\s+)?([\w.]+)[^=]*?<?=(?!=)", code)
            names = ([target[4]] if target and target[4] not in ("if", "return")
                     else re.findall(r"[A-Za-z_][\w.]*", code))
            words = {part for name in names if not name.isupper()
                     for part in re.split(r"[._]", name)}
            kind = ("control" if words & HANDSHAKE or not words & DATA and (
                words & CONTROL or flags & set(names)) else "data")
            operators = [name for name, operator in OPERATORS.items() if operator(code)]
            if operators and not ("reset" in blocks and kind == "data"):
                test = FILE_TESTS.get(file) or UNIT_TESTS.get(unit) or (
                    "unit-weather" if {"g_flop", "g_one_row"} & set(blocks) else "unit-hist")
                pool.append(dict(unit=unit, kind=kind, file=file, line=number, code=code,
                                 text=line, operators=operators, test=test))
    return pool

def compiles(unit, file, number, text):
    """The group's builds (kl_top's default and minimal, or kl_xcorr) still compile in slang with
    the line changed."""
    with tempfile.TemporaryDirectory() as scratch:
        shutil.copytree(ROOT / "rtl", Path(scratch) / "rtl")
        lines = (ROOT / file).read_text().splitlines(keepends=True)
        lines[number - 1] = text + "\n"
        (Path(scratch) / file).write_text("".join(lines))
        return all(subprocess.run(["slang", "--quiet", *build], cwd=scratch,
                                  capture_output=True).returncode == 0
                   for build in GROUPS[group_of(unit)]["builds"])

def shuffled(generator, items):
    return generator.sample(items, len(items))

def draw(rows):
    """Fill each group's kinds up to its rows: one for every unit with such lines first, then for
    the unit with the fewest rows for its pool. Lines are taken in the order shuf gives from the
    seed."""
    pool, taken, plan = candidates(), {(row["file"], int(row["line"])) for row in rows}, {}
    for group in GROUPS.values():
        units = group["units"]
        for kind, total in group["rows"].items():
            size = {unit: sum(c["unit"] == unit and c["kind"] == kind for c in pool)
                    for unit in units}
            have = {unit: sum(r["unit"] == unit and r["kind"] == kind for r in rows)
                    for unit in units}
            for _ in range(total - sum(have.values())):
                unit = min((unit for unit in units if size[unit]),
                           key=lambda unit: (have[unit] > 0, have[unit] / size[unit]))
                have[unit] += 1
                plan[unit, kind] = plan.get((unit, kind), 0) + 1
    with tempfile.NamedTemporaryFile() as source:
        source.write(b"".join(hashlib.sha256(f"kl-mutants {SEED}-{len(rows)} {block}".encode())
                              .digest() for block in range(1 << 14)))
        source.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}"], capture_output=True,
                               text=True, check=True,
                               input="".join(f"{c['file']}:{c['line']}\n" for c in pool)).stdout
    lines = {f"{c['file']}:{c['line']}": c for c in pool}
    for line in (lines[key] for key in order.split()):
        if not plan.get((line["unit"], line["kind"])) or (line["file"], line["line"]) in taken:
            continue
        # The first operator, in an order seeded by the row's id, whose change compiles
        mutant = f"M{1 + max(int(row['id'][1:]) for row in rows):02d}"
        generator, indent = random.Random(f"{SEED}-{mutant}"), re.match(r"\s*", line["text"])[0]
        fault = next(((name, indent + new.strip())
                      for name in shuffled(generator, list(OPERATORS))
                      for new in shuffled(generator, OPERATORS[name](line["code"]))
                      if compiles(line["unit"], line["file"], line["line"],
                                  indent + new.strip())), None)
        if fault:
            rows.append(dict(id=mutant, unit=line["unit"], kind=line["kind"], file=line["file"],
                             line=line["line"], operator=fault[0], old=line["text"].strip(),
                             new=fault[1].strip(), test=line["test"], waiver=""))
            print(*rows[-1].values())
            plan[line["unit"], line["kind"]] -= 1
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=list(rows[0]), lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    if any(plan.values()):
        sys.exit(f"kl_mutants: too few lines for {[slot for slot, need in plan.items() if need]}")

def copy_tree(name):
    """rtl/ is copied and the rest linked, so that the make targets build the changed RTL."""
    shutil.rmtree(BUILD / name, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", BUILD / name / "rtl")
    for entry in (entry for entry in ROOT.iterdir() if entry.name not in ("rtl", "build", ".git")):
        (BUILD / name / entry.name).symlink_to(entry)
    return BUILD / name

def apply(copy, row):
    """Change the row's line, found by its text where edits above have moved it."""
    path = copy / row["file"]
    if not path.is_file():
        return "no file"
    lines = path.read_text().splitlines(keepends=True)
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    number = int(row["line"]) - 1
    if number not in found:
        if len(found) != 1:
            return "line gone"
        number = found[0]
    lines[number] = re.match(r"\s*", lines[number])[0] + row["new"] + "\n"
    path.write_text("".join(lines))
    return None

def make(copy, test, limit, log):
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(["make", "-C", str(copy), test], stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            code = process.wait() and None
    return code, time.monotonic() - start

def prove(row, copy):
    """Equivalence proof of a survivor whose waiver reads 'eqy TOP FILE...'."""
    _, top, *sources = row["waiver"].split()
    work = BUILD / f"{row['id']}-eqy"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    read = [f"read_slang {' '.join(str(tree / name) for name in sources)} --top {top}\n"
            f"prep -top {top}\n" for tree in (ROOT, copy)]
    # Both strategies are k-induction to depth 5 on the same partitions. sat runs inside one yosys
    # per partition and takes a fraction of a second where sby takes seconds, so sby only gets the
    # partitions that sat cannot take (memories) or leaves unproven.
    (work / "proof.eqy").write_text(f"[gold]\n{read[0]}\n[gate]\n{read[1]}\n"
                                    "[strategy sat]\nuse sat\ndepth 5\n\n"
                                    "[strategy sby]\nuse sby\ndepth 5\nengine smtbmc bitwuzla\n")
    with open(work / "eqy.log", "w") as log:
        try:
            return subprocess.run(["eqy", "-f", "proof.eqy", "-d", "run"], cwd=work, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=1800).returncode == 0
        except subprocess.TimeoutExpired:
            return False

def outcome(row, limit, build_error, dry_run):
    copy = copy_tree(row["id"])
    status = apply(copy, row)
    if status or dry_run or not limit:
        return status or ("applied" if dry_run else "base fails")
    log = BUILD / f"{row['id']}.log"
    code, _ = make(copy, row["test"], limit, log)
    if code and any(build_error.search(path.read_text(errors="replace"))
                    for path in [log, *(copy / "build").rglob("sim.log")]):
        return "build error"
    if code is None or code:
        return "time-out" if code is None else "killed"
    if row["waiver"].startswith("eqy "):
        return "equivalent" if prove(row, copy) else "survived"
    return "waived" if row["waiver"] else "survived"

def run(rows, args):
    waivers = [row for row in rows if row["waiver"] and not row["waiver"].startswith("eqy ")]
    if len(waivers) > WAIVERS_MAX:
        sys.exit(f"kl_mutants: {len(waivers)} waivers, at most {WAIVERS_MAX} are allowed")
    rows = [row for row in rows if not args.ids or row["id"] in args.ids]
    # The simulator's compile error pattern is kept with its other settings in tools/
    pattern = subprocess.run(["make", "-s", "-f", "tools/tools.mk", "--eval",
                              "pattern: ; @:$(info $(SIM_BUILD_ERROR))", "pattern"],
                             cwd=ROOT, capture_output=True, text=True).stdout.strip()
    if not pattern:
        sys.exit("kl_mutants: no SIM_BUILD_ERROR in tools/tools.mk to tell a build error")
    BUILD.mkdir(parents=True, exist_ok=True)
    tests, limit = sorted({row["test"] for row in rows}), {}
    with ThreadPoolExecutor(args.jobs) as pool:
        # Each test runs on the unchanged tree first, and one that fails there kills nothing
        base = copy_tree("base")
        clean = pool.map(lambda test: (0, 0) if args.dry_run else make(
            base, test, args.timeout or 3600, BUILD / f"base-{test}.log"), tests)
        for test, (code, seconds) in zip(tests, clean):
            limit[test] = (args.timeout or max(120.0, 5 * seconds)) if code == 0 else 0
            print(f"base {test:22} {'passed' if code == 0 else 'FAILED'} in {seconds:.0f} s")
        results = list(pool.map(lambda row: outcome(
            row, limit[row["test"]], re.compile(pattern, re.M), args.dry_run), rows))
    with (BUILD / "results.csv").open("w") as handle:
        handle.write("id,unit,kind,test,outcome\n")
        for row, result in zip(rows, results):
            handle.write(f"{row['id']},{row['unit']},{row['kind']},{row['test']},{result}\n")
            print(f"{row['id']:4} {row['unit']:8} {row['kind']:8} {row['test']:22} {result}")
    print(", ".join(f"{results.count(result)} {result}" for result in sorted(set(results))))
    return 0 if all(result in ("killed", "equivalent", "waived") for result in results) else 1

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("candidates", "draw", "run"))
    parser.add_argument("ids", nargs="*", help="rows to run, all by default")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=float, default=0,
                        help="seconds per row, five times the clean run by default")
    parser.add_argument("--dry-run", action="store_true", help="copy and change only")
    args = parser.parse_args()
    with TABLE.open(newline="") as handle:
        rows = list(csv.DictReader(handle))
    if args.command == "run":
        sys.exit(run(rows, args))
    if args.command == "draw":
        return draw(rows)
    for line in candidates():
        print(f"{line['unit']:8} {line['kind']:8} {line['file']}:{line['line']:<4} "
              f"{','.join(line['operators']):32} {line['text'].strip()}")

if __name__ == "__main__":
    main()
