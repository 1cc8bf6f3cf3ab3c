#!/usr/bin/env python3
import argparse
import json
import os
import re
import subprocess
import sys

MODULE_LINE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|[A-Za-z_]\w*)\s*;")
BOX_NAME = re.compile(r"^(flt_[a-z0-9_]+)\$(flt_toe\..+)$")
INSTANCE_LINE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")

# The testbench reads these unit instances by name, so each gets a stand-in
# scope of that name and the netlist instance takes another.
PROBES = {
    "u_conn": ("flt_gate_conn_probe", ["other_valid_i", "other_ready_o", "other_i", "dec_valid_o", "dec_o",
                                       "ack_valid_o", "ack_o", "drain_valid_o"]),
    "u_bufmgr": ("flt_gate_bufmgr_probe", ["free_count_o"]),
}


class Failure(Exception):
    pass


def plain(name):
    return name[1:] if name.startswith("\\") else name


def split_modules(path):
    if not os.path.isfile(path):
        raise Failure(f"no netlist at {path}")
    modules = {}
    order = []
    current = None
    with open(path) as text:
        for line in text:
            match = MODULE_LINE.match(line)
            if match:
                current = plain(match.group(1))
                modules[current] = [line]
                order.append(current)
            elif current is not None:
                modules[current].append(line)
                if line.startswith("endmodule"):
                    current = None
    if current is not None:
        raise Failure(f"{path}: module {current} has no endmodule")
    return modules, order


def ports_of(lines):
    ports = []
    for line in lines:
        match = PORT_LINE.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
            ports.append((plain(name), direction, width))
    return ports


def connections(block):
    # .port(expression) pairs of one instance, expressions kept as written
    text = "".join(block)
    pairs = {}
    index = 0
    while True:
        start = text.find(".", index)
        if start < 0:
            break
        open_at = text.find("(", start)
        name = text[start + 1:open_at].strip()
        depth = 0
        for position in range(open_at, len(text)):
            if text[position] == "(":
                depth += 1
            elif text[position] == ")":
                depth -= 1
                if depth == 0:
                    break
        pairs[plain(name)] = text[open_at + 1:position].strip()
        index = position + 1
    return pairs


def parameters(repo, top, cfg, scope, json_path, overrides=()):
    command = ["slang", "--quiet", "-D", "SYNTHESIS", "-D", "FLT_SYNTH_MACROS", "--compat=vcs",
               "--ignore-unknown-modules", "--top", top, "-G", f"CFG={cfg}",
               *[item for pair in overrides for item in ("-G", f"{pair[0]}={pair[1]}")],
               "-f", "rtl/flt_toe.f", "--ast-json", json_path, "--ast-json-scope", scope]
    result = subprocess.run(command, cwd=repo, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        raise Failure(f"slang could not elaborate {top}:\n{result.stdout[-2000:]}")
    with open(json_path) as text:
        document = json.load(text)
    values = {}
    for member in document.get("body", {}).get("members", []):
        if member.get("kind") == "Parameter":
            values[member["name"]] = member.get("value", member.get("initializer", {}).get("constant"))
    if not values:
        raise Failure(f"slang gave no parameters for {scope}")
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--glue", required=True)
    parser.add_argument("--unit", action="append", default=[], help="run=netlist")
    parser.add_argument("--top", action="append", default=[], help="run=top module of its netlist")
    parser.add_argument("--params", action="append", default=[], help="run=name value ... of its run")
    parser.add_argument("--cfg", required=True)
    parser.add_argument("--build", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--repo", default=".")
    args = parser.parse_args()
    unit_netlists = dict(entry.split("=", 1) for entry in args.unit)
    run_tops = dict(entry.split("=", 1) for entry in args.top)
    run_params = {}
    for entry in args.params:
        run, words = entry.split("=", 1)
        words = words.split()
        run_params[run] = list(zip(words[0::2], words[1::2]))
    work = os.path.dirname(os.path.abspath(args.out))
    os.makedirs(work, exist_ok=True)

    glue, glue_order = split_modules(args.glue)
    if "flt_toe" not in glue:
        raise Failure(f"{args.glue} holds no module flt_toe")
    boxes = {name: BOX_NAME.match(name) for name in glue_order if BOX_NAME.match(name)}
    if not boxes:
        raise Failure(f"{args.glue} holds no emptied unit")

    # Unit netlists, ports and parameters
    # Each emptied instance takes the run of its module whose ports and parameters match its own. Type
    # parameters are compared through the port widths of the netlists.
    units = {}
    chosen = {}
    problems = []
    for name, match in sorted(boxes.items()):
        unit, path = match.groups()
        runs = [run for run in unit_netlists if run_tops.get(run, run) == unit]
        if not runs:
            problems.append(f"{path}: no unit run of {unit}")
            continue
        own = parameters(args.repo, "flt_toe", args.cfg, path, os.path.join(work, "instance.json"))
        box_ports = ports_of(glue[name])
        mismatches = []
        for run in runs:
            if run not in units:
                try:
                    modules, order = split_modules(unit_netlists[run])
                except Failure as failure:
                    mismatches.append(f"{run}: {failure}")
                    continue
                if order != [unit]:
                    mismatches.append(f"{unit_netlists[run]} holds {', '.join(order)}, not the one module {unit}")
                    continue
                units[run] = modules[unit]
            unit_ports = ports_of(units[run])
            if box_ports != unit_ports:
                differences = sorted(set(box_ports) ^ set(unit_ports))
                mismatches.append(f"ports differ from the {run} run ("
                                  + ", ".join(f"{p[1]} {p[0]} [{p[2]}]" for p in differences[:8]) + ")")
                continue
            values = parameters(args.repo, unit, args.cfg, unit, os.path.join(work, "unit.json"),
                                run_params.get(run, []))
            differing = [f"{key} is {own.get(key)} here and {values.get(key)} in the {run} run"
                         for key in sorted(set(own) | set(values)) if own.get(key) != values.get(key)]
            if differing:
                mismatches.append(", ".join(differing))
                continue
            chosen[name] = run
            break
        if name not in chosen:
            problems.append(f"{path}: " + "; ".join(mismatches))
    if problems:
        raise Failure("the unit runs do not make up flt_toe:\n  " + "\n  ".join(problems))

    # Netlist of the whole design
    counts = {}
    new_names = {}
    for name, match in boxes.items():
        unit = match.group(1)
        counts[unit] = counts.get(unit, 0) + 1
    seen = {}
    for name, match in sorted(boxes.items()):
        unit = match.group(1)
        seen[unit] = seen.get(unit, 0) + 1
        suffix = f"_{seen[unit] - 1}" if counts[unit] > 1 else ""
        new_names[name] = "flt_gate_" + unit[len("flt_"):] + suffix

    top = glue["flt_toe"]
    result = []
    index = 0
    probes = []
    while index < len(top):
        line = top[index]
        match = INSTANCE_LINE.match(line)
        if match and plain(match.group(2)) in new_names:
            indent, module, instance = match.groups()
            block = []
            end = index + 1
            while not top[end].strip().startswith(");"):
                block.append(top[end])
                end += 1
            instance = plain(instance)
            if instance in PROBES:
                probes.append((instance, connections(block)))
                instance = instance + "_netlist"
            result.append(f"{indent}{new_names[plain(module)]} {instance} (\n")
            result.extend(block)
            result.append(top[end])
            index = end + 1
            continue
        result.append(line)
        index += 1
    for instance in PROBES:
        if instance not in [probe[0] for probe in probes]:
            raise Failure(f"flt_toe has no unit instance {instance}")

    # Stand-in scopes and the build parameter of the testbench
    header_end = next(i for i, line in enumerate(result) if line.rstrip().endswith(");"))
    inserted = [f"  parameter integer BUILD = {args.build};\n"]
    for instance, pairs in probes:
        module, names = PROBES[instance]
        missing = [name for name in names if name not in pairs]
        if missing:
            raise Failure(f"{instance}: no connection of {', '.join(missing)}")
        settings = ""
        if instance == "u_bufmgr":
            bufmgr = next(name for name in boxes if boxes[name].group(1) == "flt_bufmgr")
            width = dict((p[0], p[2]) for p in ports_of(units[chosen[bufmgr]]))["free_count_o"]
            settings = f" #(.COUNT_BITS({width // 3}))"
        ports = ",\n".join(f"    .{name}({pairs[name]})" for name in names)
        inserted.append(f"  {module}{settings} {instance} (\n{ports}\n  );\n")
    result[header_end + 1:header_end + 1] = inserted

    with open(args.out, "w") as out:
        for name in glue_order:
            if name in boxes:
                continue
            out.writelines(result if name == "flt_toe" else glue[name])
        for name in sorted(boxes):
            lines = units[chosen[name]]
            header = MODULE_LINE.match(lines[0])
            out.write(lines[0].replace(header.group(1), new_names[name], 1))
            out.writelines(lines[1:])
    cells = sum(1 for name in boxes for line in units[chosen[name]] if "_ASAP7_75t_R " in line)
    cells += sum(1 for line in glue["flt_toe"] if "_ASAP7_75t_R " in line)
    print(f"assembled {len(boxes)} unit instances into flt_toe, about {cells} cells: {args.out}")


if __name__ == "__main__":
    try:
        main()
    except Failure as failure:
        print(f"FAIL gate-top: {failure}")
        sys.exit(1)
