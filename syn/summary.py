#!/usr/bin/env python3
import re
import sys
from pathlib import Path

SECTION = re.compile(r"^=== (.+) ===$", re.MULTILINE)
STAT_CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
STAT_MACRO = re.compile(r"^\s+(\d+)\s+\S+\s+(fake\w+)$")
STAT_AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([\d.]+)$")
STAT_SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+\\?(\w+)\$")
SLACK = re.compile(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)")
END_SLACK = re.compile(r"^\S+ \(\S+\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
WORST = re.compile(r"^worst slack (max|min) (-?[\d.]+)$", re.MULTILINE)
OUTPUT_PIN = re.compile(r"^\s+\d+\s+[-\d.]+\s+[-\d.]+\s+[v^]\s+\S+\s+\((\w+)\)")
NOT_LOGIC = re.compile(r"^(DFF|ASYNC_DFF|DHL|DLL|BUF|HB\d|fake|in$)")

# Runs whose top module has another name, and the runs that stand for the instances of one module
TOPS = {"flt_tso_retx": "flt_tso"}
INSTANCE_RUNS = {"flt_tso": ["flt_tso", "flt_tso_retx"]}

# Checks by path delay and group, as the report names them
CHECKS = {("max", "clk"): "setup", ("min", "clk"): "hold",
          ("max", "asynchronous"): "recovery", ("min", "asynchronous"): "removal"}


def read_stat(path, top):
    # Only the top module counts, because the unit tops emptied in the flt_toe run hold tie cells
    text = path.read_text()
    names = SECTION.findall(text)
    bodies = SECTION.split(text)[2::2]
    for name, body in zip(names, bodies):
        if name.lstrip("\\") != top:
            continue
        cells, area, macros, units = None, None, {}, {}
        for line in body.splitlines():
            if m := STAT_SUBMODULE.match(line):
                units[m.group(2)] = units.get(m.group(2), 0) + int(m.group(1))
            elif m := STAT_CELLS.match(line):
                cells = int(m.group(1))
            elif m := STAT_MACRO.match(line):
                macros[m.group(2)] = int(m.group(1))
            elif (m := STAT_AREA.match(line)) and m.group(1) == top:
                area = float(m.group(2))
        if cells is None or area is None:
            raise ValueError(f"{path}: no cell total or area of {top}")
        return cells, area, macros, units
    raise ValueError(f"{path}: no statistics of {top}")


def read_timing(path):
    text = path.read_text()
    worst = dict(WORST.findall(text))
    if set(worst) != {"max", "min"}:
        raise ValueError(f"{path}: no worst slack max and min")
    full, _, ends = text.partition("min_delay/hold group")
    slacks = {}
    clock_path = None
    for chunk in full.split("Startpoint: ")[1:]:
        lines = chunk.splitlines()
        group = re.search(r"Path Group: (\S+)", chunk)
        corner = re.search(r"Corner: (\w+)", chunk)
        end = re.search(r"Endpoint: (\S+)", chunk)
        slack = next((m for line in lines if (m := SLACK.match(line))), None)
        if not (group and corner and end and slack):
            raise ValueError(f"{path}: path not parsed")
        slacks[("max", group.group(1))] = float(slack.group(1))
        if group.group(1) == "clk":
            levels = sum(1 for line in lines
                         if (m := OUTPUT_PIN.match(line)) and not NOT_LOGIC.match(m.group(1)))
            clock_path = {"start": lines[0].split()[0], "end": end.group(1),
                          "corner": corner.group(1), "levels": levels}
    for chunk in ("min_delay/hold group" + ends).split("min_delay/hold group ")[1:]:
        group = chunk.split()[0]
        rows = [m for line in chunk.splitlines() if (m := END_SLACK.match(line))]
        if not rows:
            raise ValueError(f"{path}: minimum delay group {group} not parsed")
        slacks[("min", group)] = min(float(m.group(1)) for m in rows)
    if clock_path is None or ("min", "clk") not in slacks:
        raise ValueError(f"{path}: no path in group clk")
    unknown = set(slacks) - set(CHECKS)
    if unknown:
        raise ValueError(f"{path}: unexpected path groups {sorted(unknown)}")
    return {CHECKS[key]: value for key, value in slacks.items()}, worst, clock_path


def main():
    root = Path(sys.argv[1])
    failed = False
    rows = []
    results = {}
    for run in sys.argv[2:]:
        unit, build = run.rsplit("-", 1)
        reports = root / run / "reports" / "asap7" / f"{unit}_{build}_full" / "base"
        try:
            cells, area, macros, units = read_stat(reports / "synth_stat.txt", TOPS.get(unit, unit))
            slacks, worst, path = read_timing(reports / "synth_timing.rpt")
        except (OSError, ValueError) as error:
            print(f"FAIL {run}: {error}")
            failed = True
            continue
        if path["corner"] != "WC":
            print(f"FAIL {run}: worst path reported at corner {path['corner']}")
            failed = True
        negative = [f"{check} {slack:.0f} ps" for check, slack in slacks.items() if slack < 0]
        negative += [f"worst {delay} {float(slack):.0f} ps" for delay, slack in worst.items() if float(slack) < 0]
        if negative:
            print(f"FAIL {run}: negative slack, {', '.join(negative)}")
            failed = True
        macro_text = ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"
        results[(unit, build)] = (cells, area, macros, units)
        figures = [f"{slacks[check]:.0f}" if check in slacks else "-"
                   for check in ("setup", "hold", "recovery", "removal")]
        rows.append((unit, build, str(cells), f"{area:.0f}", macro_text, *figures,
                     path["start"], path["end"], str(path["levels"])))

    # The flt_toe run names the emptied unit instances of its build. A unit run in
    # the 100G build only gives the same netlist in the other build.
    for build in ("100g", "4x25g"):
        if ("flt_toe", build) not in results:
            continue
        cells, area, macro_total, instances = results[("flt_toe", build)]
        macro_total = dict(macro_total)
        missing = []
        for module, count in sorted(instances.items()):
            runs = INSTANCE_RUNS.get(module, [module])
            if len(runs) != count and len(runs) > 1:
                missing.append(f"{module} (instances do not match its runs)")
                continue
            for unit in runs:
                result = results.get((unit, build), results.get((unit, "100g")))
                if not result:
                    missing.append(unit)
                    continue
                number = count if len(runs) == 1 else 1
                cells += number * result[0]
                area += number * result[1]
                for name, macros in result[2].items():
                    macro_total[name] = macro_total.get(name, 0) + number * macros
        if missing:
            print(f"total {build} leaves out units without a run: {' '.join(missing)}")
        macro_text = ", ".join(f"{count} {name}" for name, count in sorted(macro_total.items()))
        rows.append(("total", build, str(cells), f"{area:.0f}", macro_text or "none",
                     "", "", "", "", "", "", ""))

    header = ("unit", "build", "cells", "area_um2", "macros", "setup_ps", "hold_ps", "recovery_ps",
              "removal_ps", "start", "end", "levels")
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(field.ljust(width) for field, width in zip(row, widths)).rstrip())
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
