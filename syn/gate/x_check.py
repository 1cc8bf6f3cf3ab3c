#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

# CONTROL OUTPUTS
# A one-bit output is control. A wider output is control when its name marks a
# vector of handshakes, interrupts or event pulses, one bit per channel. The
# last and user bits of the AXI4 and AXI4-Stream managers are payload, which
# the protocols sample only with valid asserted.
CONTROL_WORDS = ("valid", "ready", "irq", "event", "credit", "done", "drop", "error",
                 "corrected", "uncorrectable", "truncate", "left")
PAYLOAD = re.compile(r"^m_(axi_\w*last|\w*t(last|user))$")

PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|[A-Za-z_]\w*)\s*;")
MODULE_LINE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
RESULT_LINE = re.compile(r"^GATE-X (UNKNOWN|DATA|SUMMARY) (.*)$")


def read_ports(netlist, top):
    ports = []
    inside = False
    with open(netlist) as text:
        for line in text:
            module = MODULE_LINE.match(line)
            if module:
                inside = module.group(1) == top
                continue
            if inside and line.strip().startswith("endmodule"):
                break
            port = PORT_LINE.match(line) if inside else None
            if port:
                direction, msb, lsb, name = port.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    return ports


def is_control(name, width):
    if PAYLOAD.match(name):
        return False
    return width == 1 or any(word in name.lower() for word in CONTROL_WORDS)


def write_bench(path, top, ports, clock, reset, reset_cycles, check_cycles):
    inputs = [p for p in ports if p[0] == "input" and p[1] not in (clock, reset)]
    outputs = [p for p in ports if p[0] == "output"]
    lines = ["`timescale 1ns / 1ps", "module gate_x_tb;", ""]
    lines.append(f"  reg {clock} = 1'b0;")
    lines.append(f"  reg {reset} = 1'b0;")
    for _, name, width in inputs:
        lines.append(f"  reg [{width - 1}:0] {name} = {width}'d0;")
    for _, name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("  integer cycle;")
    lines.append("  integer bits;")
    lines.append("  integer unknown_cycles;")
    lines.append("  integer index;")
    for _, name, _ in outputs:
        lines.append(f"  integer first_{name};")
    lines.append("")
    lines.append(f"  {top} dut (")
    connections = [f"      .{name}({name})" for _, name, _ in ports]
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append(f"  always #1 {clock} = ~{clock};")
    lines.append("")
    lines.append("  initial begin")
    lines.append("    unknown_cycles = 0;")
    for _, name, _ in outputs:
        lines.append(f"    first_{name} = -1;")
    lines.append(f"    repeat ({reset_cycles}) @(posedge {clock});")
    lines.append(f"    @(negedge {clock});")
    lines.append(f"    {reset} = 1'b1;")
    lines.append(f"    for (cycle = 0; cycle < {check_cycles}; cycle = cycle + 1) begin")
    lines.append(f"      @(posedge {clock});")
    lines.append(f"      @(negedge {clock});")
    lines.append("      index = 0;")
    for _, name, width in outputs:
        if not is_control(name, width):
            continue
        lines.append("      bits = 0;")
        lines.append(f"      for (index = 0; index < {width}; index = index + 1)")
        lines.append(f"        if ({name}[index] !== 1'b0 && {name}[index] !== 1'b1) bits = bits + 1;")
        lines.append("      if (bits != 0) begin")
        lines.append("        unknown_cycles = unknown_cycles + 1;")
        lines.append(f"        if (first_{name} < 0) begin")
        lines.append(f"          first_{name} = cycle;")
        lines.append(f'          $display("GATE-X UNKNOWN {name} cycle %0d bits %0d of {width} value %b", '
                     f"cycle, bits, {name});")
        lines.append("        end")
        lines.append("      end")
    lines.append("    end")
    for _, name, width in outputs:
        if is_control(name, width):
            continue
        lines.append("    bits = 0;")
        lines.append(f"    for (index = 0; index < {width}; index = index + 1)")
        lines.append(f"      if ({name}[index] !== 1'b0 && {name}[index] !== 1'b1) bits = bits + 1;")
        lines.append(f'    $display("GATE-X DATA {name} bits %0d of {width}", bits);')
    control = sum(1 for _, name, width in outputs if is_control(name, width))
    lines.append(f'    $display("GATE-X SUMMARY control %0d outputs %0d cycles %0d unknown %0d", '
                 f"{control}, {len(outputs)}, {check_cycles}, unknown_cycles);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(path, "w") as bench:
        bench.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cells", nargs="+", required=True)
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--reset", default="rst_ni")
    parser.add_argument("--reset-cycles", type=int, default=16)
    parser.add_argument("--check-cycles", type=int, default=1000)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    if not os.path.isfile(args.netlist):
        print(f"FAIL {args.top}: no netlist at {args.netlist}")
        return 1
    ports = read_ports(args.netlist, args.top)
    names = [name for _, name, _ in ports]
    if not ports or args.clock not in names or args.reset not in names:
        print(f"FAIL {args.top}: no port list with {args.clock} and {args.reset} in {args.netlist}")
        return 1
    if any(direction == "inout" or name.startswith("\\") for direction, name, _ in ports):
        print(f"FAIL {args.top}: inout or escaped port names are not handled")
        return 1

    os.makedirs(args.out, exist_ok=True)
    bench = os.path.join(args.out, "gate_x_tb.v")
    image = os.path.join(args.out, "gate_x.vvp")
    write_bench(bench, args.top, ports, args.clock, args.reset, args.reset_cycles, args.check_cycles)

    # Build and run
    compile_log = os.path.join(args.out, "compile.log")
    with open(compile_log, "w") as log:
        built = subprocess.run(["iverilog", "-g2012", "-o", image, "-s", "gate_x_tb", bench,
                                args.netlist, *args.cells], stdout=log, stderr=subprocess.STDOUT)
    if built.returncode != 0:
        print(f"FAIL {args.top}: Icarus could not compile the netlist, see {compile_log}")
        return 1
    run_log = os.path.join(args.out, "run.log")
    try:
        with open(run_log, "w") as log:
            ran = subprocess.run(["vvp", "-n", image], stdout=log, stderr=subprocess.STDOUT,
                                 timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"FAIL {args.top}: simulation ran past {args.timeout} s")
        return 1
    if ran.returncode != 0:
        print(f"FAIL {args.top}: vvp returned {ran.returncode}, see {run_log}")
        return 1

    # Verdict
    unknown = []
    data = []
    summary = None
    with open(run_log) as log:
        for line in log:
            line = line.rstrip("\n")
            if not line.startswith("GATE-X"):
                continue
            result = RESULT_LINE.match(line)
            if not result:
                print(f"FAIL {args.top}: unparsed line: {line}")
                return 1
            kind, rest = result.groups()
            if kind == "UNKNOWN":
                unknown.append(rest)
            elif kind == "DATA":
                fields = rest.split()
                if len(fields) != 5 or not fields[2].isdigit():
                    print(f"FAIL {args.top}: unparsed line: {line}")
                    return 1
                if int(fields[2]) != 0:
                    data.append(f"{fields[0]} {fields[2]} of {fields[4]}")
            else:
                fields = rest.split()
                if len(fields) != 8 or not all(fields[i].isdigit() for i in (1, 3, 5, 7)):
                    print(f"FAIL {args.top}: unparsed line: {line}")
                    return 1
                summary = dict(zip(fields[0::2], map(int, fields[1::2])))
    if summary is None or summary["cycles"] != args.check_cycles:
        print(f"FAIL {args.top}: the run left no summary, see {run_log}")
        return 1
    for entry in data:
        print(f"  data output with unknown bits at the end: {entry}")
    for entry in unknown:
        print(f"  unknown control output: {entry[:300]}")
    if unknown or summary["unknown"] != 0:
        print(f"FAIL {args.top}: {len(unknown)} of {summary['control']} control outputs unknown "
              f"within {args.check_cycles} cycles after reset")
        return 1
    print(f"PASS {args.top}: {summary['control']} control outputs known for {args.check_cycles} cycles "
          f"after reset ({summary['outputs']} outputs)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
