#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CHECK = re.compile(r"^slack (WC|BC) (setup|hold) (-?[\d.]+)$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
CELLS = re.compile(r"^Cell type report:.*?^\s+Total\s+(\d+)", re.MULTILINE | re.DOTALL)
FILL = re.compile(r"^\s+Fill cell\s+(\d+)", re.MULTILINE)
CORNER_CHECKS = [(corner, check) for corner in ("WC", "BC") for check in ("setup", "hold")]


def read_run(root, run):
    unit, build = run.rsplit("-", 1)
    nickname = f"{unit}_{build}_small"
    reports = root / run / "reports" / "asap7" / nickname / "base"
    logs = root / run / "logs" / "asap7" / nickname / "base"
    text = (reports / "pnr_check.rpt").read_text()
    routed = re.search(r"^routed (\d)$", text, re.MULTILINE)
    slacks = {}
    for line in text.splitlines():
        if m := CHECK.match(line):
            slacks[(m.group(1), m.group(2))] = float(m.group(3))
    if routed is None or set(slacks) != set(CORNER_CHECKS):
        raise ValueError("check report incomplete")
    counts = VIOLATIONS.findall((logs / "5_2_route.log").read_text())
    if not counts:
        raise ValueError("no violation count in the detailed route log")
    # Cells placed, fill cells left out
    report = (logs / "6_report.log").read_text()
    cells = CELLS.search(report)
    fill = FILL.search(report)
    if cells is None:
        raise ValueError("no cell count in the final report")
    placed = int(cells.group(1)) - (int(fill.group(1)) if fill else 0)
    return routed.group(1) == "1", int(counts[-1]), slacks, str(placed)


def main():
    root = Path(sys.argv[1])
    failed = False
    rows = []
    for run in sys.argv[2:]:
        unit, build = run.rsplit("-", 1)
        try:
            routed, violations, slacks, cells = read_run(root, run)
        except (OSError, ValueError) as error:
            print(f"FAIL {run}: {error}")
            failed = True
            rows.append((unit, build, "no result", "", "", "", "", "", ""))
            continue
        faults = [] if routed else ["unrouted nets"]
        if violations:
            faults.append(f"{violations} DRC violations")
        faults += [f"{check} {corner} {slacks[(corner, check)]:.0f} ps"
                   for corner, check in CORNER_CHECKS if slacks[(corner, check)] < 0]
        if faults:
            print(f"FAIL {run}: {', '.join(faults)}")
            failed = True
        rows.append((unit, build, cells, "yes" if routed else "no", str(violations),
                     *(f"{slacks[key]:.0f}" for key in CORNER_CHECKS)))
    header = ("unit", "build", "cells", "routed", "drc", "setup_WC", "hold_WC", "setup_BC", "hold_BC")
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(field.ljust(width) for field, width in zip(row, widths)).rstrip())
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
