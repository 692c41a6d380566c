#!/usr/bin/env python3
"""Checks the functional cell models against the platform's UDP models on one netlist in Icarus."""
import re
import subprocess
import sys
from pathlib import Path

CLOCK = re.compile(r"^(clk\w*|\w*_clk|pclk)$")
RESET = re.compile(r"^(rst\w*_n|\w*_rst_n|presetn)$")
HALF_PERIOD = 1000
RESET_CYCLES = 4


def fail(message):
    print(f"gls cell check: {message}")
    sys.exit(1)


def ports(netlist, top):
    text = netlist.read_text()
    start = re.search(rf"^module {re.escape(top)}\(", text, re.M)
    if not start:
        fail(f"{netlist} has no module {top}")
    body = text[start.end():text.find("\nendmodule", start.end())]
    found = []
    for m in re.finditer(r"^\s*(input|output)\s+(\[(\d+):(\d+)\]\s+)?(\S+);", body, re.M):
        width = 1 if m[2] is None else abs(int(m[3]) - int(m[4])) + 1
        found.append((m[1], m[5].lstrip("\\"), width))
    return found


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
        instances.append(f"  {m[1]} u_{len(instances)} ({', '.join(pins)});")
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
    lines = ["`timescale 1ps/1ps", "module lbn_gls_cell_tb;", "  reg clock;", f"  integer seed = {seed};",
             "  integer cycle;", "  integer trace;"]
    for direction, name, width in port_list:
        if name in clocks:
            continue
        lines.append(f"  {'wire' if direction == 'output' else 'reg'} [{width - 1}:0] {name};")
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
        words = ", ".join("$random(seed)" for _ in range((width + 31) // 32))
        lines.append(f"      {name} = {{{words}}};")
    # reset asserted at the start and in about one cycle of 50, asynchronous to the clock edge
    for name in resets:
        lines.append(f"      {name} = (cycle >= {RESET_CYCLES}) && (($random(seed) & 63) >= 1);")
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


def main():
    if len(sys.argv) not in (6, 7):
        fail("usage: cell_check.py <netlist> <top> <platform stdcell folder> <models .v> <work folder> [cycles]")
    netlist, top, cells, models, work = (Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3]),
                                         Path(sys.argv[4]), Path(sys.argv[5]))
    cycles = int(sys.argv[6]) if len(sys.argv) == 7 else 20000
    work.mkdir(parents=True, exist_ok=True)
    if str(netlist) == "every":
        netlist = work / "lbn_every_cell.v"
        print(f"gls cell check: {every_cell(models, netlist)} cells in {netlist}")
    for path in (netlist, models, cells / "empty.v"):
        if not path.is_file():
            fail(f"missing {path}")
    tb = work / "lbn_gls_cell_tb.v"
    text, count, bits = testbench(top, ports(netlist, top), cycles, 1)
    tb.write_text(text)
    macros = sorted(Path(__file__).resolve().parent.parent.glob("macro/*.sv"))
    platform = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    reference = simulate(work / "udp", [tb, netlist] + platform + macros, "platform")
    generated = simulate(work / "functional", [tb, netlist, models] + macros, "functional")
    if len(reference) != cycles or len(generated) != cycles:
        fail(f"traces of {len(reference)} and {len(generated)} lines, {cycles} expected")

    # every output bit of every cycle, X included
    mismatches = [(a, b) for a, b in zip(reference, generated) if a != b]
    unknown = sum(1 for line in reference if "x" in line or "z" in line)
    changes = sum(1 for a, b in zip(reference, reference[1:]) if a.split()[1:] != b.split()[1:])
    print(f"gls cell check {top}: {cycles} cycles, {count} outputs ({bits} bits), "
          f"{changes} cycles with an output change, {unknown} reference cycles with an X or Z output, "
          f"{len(mismatches)} cycles differ")
    if mismatches:
        for a, b in mismatches[:5]:
            print(f"  platform   {a[:200]}")
            print(f"  functional {b[:200]}")
        fail("functional models differ from the platform models")
    if changes < cycles // 10:
        fail("outputs too quiet for the check to mean anything")
    print("PASS")


main()
