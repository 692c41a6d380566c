#!/usr/bin/env python3
"""Checks the functional cell models against the platform's UDP models on one netlist in Icarus."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "syn"))
from gls_reset import ports  # noqa: E402

CLOCK = re.compile(r"^(clk\w*|\w*_clk|pclk)$")
RESET = re.compile(r"^(rst\w*_n|\w*_rst_n|presetn)$")
HALF_PERIOD = 1000
RESET_CYCLES = 4


def fail(message):
    print(f"gls cell check: {message}")
    sys.exit(1)


def every_cell(models, path):
    # one instance of every modelled cell, all inputs but the clock from one random port
    text = models.read_text()
    instances = []
    inputs = 0
    outputs = 0
    for m in re.finditer(r"^module (\w+) \(([^)]*)\);(.*?)^endmodule", text, re.M | re.S):
        pins = []
        for direction, pin in re.findall(r"^\s*(input|output) (\w+);", m[3], re.M):
            if direction == "input" and pin == "CLK":
                pins.append(f".{pin}(clk)")
            elif direction == "input":
                pins.append(f".{pin}(cell_in[{inputs}])")
                inputs += 1
            else:
                pins.append(f".{pin}(cell_out[{outputs}])")
                outputs += 1
        # one connection a line, as yosys writes them
        instances.append(f"  {m[1]} u_{len(instances)} (\n" + ",\n".join(f"    {p}" for p in pins) + "\n  );")
    lines = ["module lbn_every_cell(clk, cell_in, cell_out);", "  input clk;",
             f"  input [{inputs - 1}:0] cell_in;", f"  output [{outputs - 1}:0] cell_out;"]
    path.write_text("\n".join(lines + instances + ["endmodule"]) + "\n")
    return len(instances)


def testbench(top, port_list, cycles, seed):
    inputs = [p for p in port_list if p[0] == "input"]
    outputs = [p for p in port_list if p[0] == "output"]
    clocks = [name for _, name, _ in inputs if CLOCK.match(name)]
    resets = [name for _, name, _ in inputs if RESET.match(name)]
    data = [(name, width) for _, name, width in inputs if name not in clocks and name not in resets]
    if not clocks or not outputs:
        fail(f"{top}: no clock or no output")
    lines = ["`timescale 1ps/1ps", "module lbn_gls_cell_tb;", "  reg clock;", f"  reg [63:0] state = 64'd{seed};",
             "  integer cycle;", "  integer trace;"]
    for direction, name, width in port_list:
        if name in clocks:
            continue
        lines.append(f"  {'wire' if direction == 'output' else 'reg'} [{width - 1}:0] {name};")
    # xorshift, so that icarus and verilator see the same stimulus
    lines += ["  function [31:0] random_word;",
              "    input dummy;",
              "    begin",
              "      state = state ^ (state << 13);",
              "      state = state ^ (state >> 7);",
              "      state = state ^ (state << 17);",
              "      random_word = state[63:32];",
              "    end",
              "  endfunction"]
    lines.append(f"  {top} dut (")
    lines.append(",\n".join(f"      .{name}({'clock' if name in clocks else name})" for _, name, _ in port_list))
    lines.append("  );")
    lines.append(f"  initial begin clock = 1'b0; forever #{HALF_PERIOD} clock = ~clock; end")
    lines.append("  initial begin")
    lines.append("    trace = $fopen(\"trace.txt\", \"w\");")
    for name in resets:
        lines.append(f"    {name} = 1'b0;")
    lines.append(f"    for (cycle = 0; cycle < {cycles}; cycle = cycle + 1) begin")
    # sample and drive halfway through the low phase, away from both clock edges
    lines.append("      @(negedge clock);")
    lines.append(f"      #{HALF_PERIOD // 2};")
    outputs_format = " ".join("%b" for _ in outputs)
    outputs_names = ", ".join(name for _, name, _ in outputs)
    lines.append(f"      $fdisplay(trace, \"%0d {outputs_format}\", cycle, {outputs_names});")
    for name, width in data:
        words = ", ".join("random_word(0)" for _ in range((width + 31) // 32))
        lines.append(f"      {name} = {{{words}}};")
    # reset asserted at the start and in about one cycle of 50, asynchronous to the clock edge
    for name in resets:
        lines.append(f"      {name} = (cycle >= {RESET_CYCLES}) && ((random_word(0) & 63) >= 1);")
    lines.append("    end")
    lines.append("    $fclose(trace);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", len(outputs), sum(w for _, _, w in outputs)


def simulate(work, sources, label):
    work.mkdir(parents=True, exist_ok=True)
    build = ["iverilog", "-g2012", "-o", "sim.vvp", "-s", "lbn_gls_cell_tb"] + [str(s.resolve()) for s in sources]
    result = subprocess.run(build, cwd=work, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        fail(f"iverilog failed with the {label} models")
    result = subprocess.run(["vvp", "-n", "sim.vvp"], cwd=work, capture_output=True, text=True)
    if result.returncode != 0 or not (work / "trace.txt").is_file():
        print(result.stdout + result.stderr)
        fail(f"simulation with the {label} models failed")
    return (work / "trace.txt").read_text().splitlines()


def verilate(work, sources):
    work.mkdir(parents=True, exist_ok=True)
    build = ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--build-jobs", "2",
             "--top-module", "lbn_gls_cell_tb", "-Mdir", "obj", "-o", "sim",
             "-MAKEFLAGS", "OPT_FAST=-O1"] + [str(s.resolve()) for s in sources]
    result = subprocess.run(build, cwd=work, capture_output=True, text=True)
    if result.returncode != 0:
        print((result.stdout + result.stderr)[-3000:])
        fail("verilator failed with the functional models")
    result = subprocess.run(["obj/sim"], cwd=work, capture_output=True, text=True)
    if result.returncode != 0 or not (work / "trace.txt").is_file():
        print(result.stdout + result.stderr)
        fail("verilator simulation with the functional models failed")
    return (work / "trace.txt").read_text().splitlines()


def compare(label, reference, other, cycles):
    if len(other) != cycles:
        fail(f"{label} trace of {len(other)} lines, {cycles} expected")
    mismatches = [(a, b) for a, b in zip(reference, other) if a != b]
    if mismatches:
        print(f"{len(mismatches)} cycles differ between the platform models and {label}")
        for a, b in mismatches[:5]:
            print(f"  platform   {a[:200]}")
            print(f"  {label:10} {b[:200]}")
        fail(f"{label} differs from the platform models")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="netlist file, or every for one instance of each modelled cell")
    parser.add_argument("top")
    parser.add_argument("cells", type=Path, help="platform stdcell model folder")
    parser.add_argument("models", type=Path, help="functional models")
    parser.add_argument("work", type=Path)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--verilator", action="store_true", help="also run the functional models in Verilator")
    parser.add_argument("--expand", action="store_true",
                        help="also check the netlist with the models expanded in place, and verilate that")
    args = parser.parse_args()
    work, models, cells, top, cycles = args.work, args.models, args.cells, args.top, args.cycles
    work.mkdir(parents=True, exist_ok=True)
    netlist = Path(args.netlist)
    if args.netlist == "every":
        netlist = work / "lbn_every_cell.v"
        print(f"gls cell check: {every_cell(models, netlist)} cells in {netlist}")
    for path in (netlist, models, cells / "empty.v"):
        if not path.is_file():
            fail(f"missing {path}")
    tb = work / "lbn_gls_cell_tb.v"
    text, count, bits = testbench(top, ports(netlist, top), cycles, 0x9E3779B97F4A7C15)
    tb.write_text(text)
    macros = sorted(Path(__file__).resolve().parent.parent.glob("macro/*.sv"))
    platform = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    reference = simulate(work / "udp", [tb, netlist] + platform + macros, "platform")
    if len(reference) != cycles:
        fail(f"platform trace of {len(reference)} lines, {cycles} expected")
    unknown = sum(1 for line in reference if "x" in line or "z" in line)
    changes = sum(1 for a, b in zip(reference, reference[1:]) if a.split()[1:] != b.split()[1:])
    print(f"gls cell check {top}: {cycles} cycles, {count} outputs ({bits} bits), "
          f"{changes} cycles with an output change, {unknown} reference cycles with an X or Z output")
    if changes < cycles // 10:
        fail("outputs too quiet for the check to mean anything")

    # every output bit of every cycle, X included
    compare("icarus", reference, simulate(work / "functional", [tb, netlist, models] + macros, "functional"),
            cycles)
    print("functional models in Icarus: every cycle matches")
    design = [netlist, models]
    if args.expand:
        expanded = work / "expanded.v"
        result = subprocess.run([sys.executable, str(Path(__file__).resolve().parent / "expand.py"), str(models),
                                 str(netlist), str(expanded)], capture_output=True, text=True)
        print(result.stdout, end="")
        if result.returncode != 0:
            fail("expansion failed")
        compare("expanded", reference, simulate(work / "expanded", [tb, expanded] + macros, "expanded"), cycles)
        print("expanded netlist in Icarus: every cycle matches")
        design = [expanded]
    if args.verilator:
        # verilator has no X, so cycles with an X in the reference are left out
        known = [i for i, line in enumerate(reference) if "x" not in line and "z" not in line]
        other = verilate(work / "verilator", [tb] + design + macros)
        if len(other) != cycles:
            fail(f"verilator trace of {len(other)} lines, {cycles} expected")
        compare("verilator", [reference[i] for i in known], [other[i] for i in known], len(known))
        form = "expanded netlist" if args.expand else "functional models"
        print(f"{form} in Verilator: every one of {len(known)} cycles without X matches")
    print("PASS")


if __name__ == "__main__":
    main()
