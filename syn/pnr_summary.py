#!/usr/bin/env python3
"""Layout summary: python3 syn/pnr_summary.py PNR_DIR UNIT=SIZE ..."""
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
KEYS = ["cells", "macros", "area", "utilization", "unrouted"] + [
    f"{check}_slack {corner}" for corner in CORNERS for check in ("setup", "hold")]
DRC_LINE = re.compile(r"violation type: |\s+\S")


def read_run(pnr_dir, unit):
    top = f"kl_{unit}_flat"
    reports = pnr_dir / unit / "flow" / "reports" / "asap7" / top / "base"
    drc = 0
    for line in (reports / "5_route_drc.rpt").read_text().splitlines():
        if not DRC_LINE.match(line):
            raise ValueError(f"unparsed line in 5_route_drc.rpt: {line!r}")
        drc += line.startswith("violation type: ")
    if not (reports / "6_signoff.rpt").is_file():
        raise ValueError(f"the run did not finish, {drc} DRC violations after routing")
    figures = {}
    for line in (reports / "6_signoff.rpt").read_text().splitlines():
        match = re.fullmatch(r"(\w+(?: WC| BC)?) (-?\d+(?:\.\d+)?)", line)
        if not match:
            raise ValueError(f"unparsed line in 6_signoff.rpt: {line!r}")
        figures[match[1]] = float(match[2])
    missing = [key for key in KEYS if key not in figures]
    if missing:
        raise ValueError(f"6_signoff.rpt lacks {', '.join(missing)}")
    figures["drc"] = drc
    return figures


def main():
    pnr_dir = pathlib.Path(sys.argv[1])
    header = f"{'unit':10} {'size':16} {'cells':>7} {'macros':>6} {'area um2':>9} {'util %':>6}"
    header += "".join(f" {check + ' ' + corner:>9}" for corner in CORNERS for check in ("setup", "hold"))
    print(header + f" {'unrouted':>8} {'DRC':>5}  result")
    failed = 0
    for item in sys.argv[2:]:
        unit, size = item.split("=", 1)
        try:
            run = read_run(pnr_dir, unit)
        except (OSError, ValueError) as error:
            print(f"{unit:10} {size:16} no figures: {error}")
            failed += 1
            continue
        slacks = [run[f"{check}_slack {corner}"] for corner in CORNERS for check in ("setup", "hold")]
        passed = run["unrouted"] == 0 and run["drc"] == 0 and min(slacks) >= 0
        failed += not passed
        row = f"{unit:10} {size:16} {run['cells']:7.0f} {run['macros']:6.0f} {run['area']:9.0f}"
        row += f" {run['utilization']:6.1f}" + "".join(f" {slack:9.1f}" for slack in slacks)
        print(row + f" {run['unrouted']:8.0f} {run['drc']:5d}  {'pass' if passed else 'FAIL'}")
    print(f"{len(sys.argv) - 2 - failed} of {len(sys.argv) - 2} runs pass")
    return 1 if failed or len(sys.argv) < 3 else 0


if __name__ == "__main__":
    sys.exit(main())
