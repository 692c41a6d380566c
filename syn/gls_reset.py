#!/usr/bin/env python3
"""Reset check of a synthesized netlist in Icarus: every control output known after reset."""
import re
import subprocess
import sys
from pathlib import Path

CLOCKS = {"clk": 1875, "clk_core": 1875, "wr_clk": 1875, "src_clk": 1875, "pclk": 1875,
          "clk_tx": 2000, "rd_clk": 2000, "dst_clk": 2000, "clk_rx": 2000}
RESET = re.compile(r"^(rst\w*_n|\w*_rst_n|presetn)$")
CONTROL = re.compile(r"valid|ready|cred|release|irq|pready|pslverr|prdata|link_up|hot_reset")
RESET_CYCLES = 16
RUN_CYCLES = 64


def fail(message):
    print(f"gls reset: {message}")
    sys.exit(1)


def ports(netlist, top):
    text = netlist.read_text()
    start = re.search(rf"^module {re.escape(top)}\(", text, re.M)
    if not start:
        fail(f"{netlist} has no module {top}")
    end = text.find("\nendmodule", start.end())
    body = text[start.end():end]
    found = []
    for m in re.finditer(r"^\s*(input|output)\s+(\[(\d+):(\d+)\]\s+)?(\S+);", body, re.M):
        width = 1 if m[2] is None else abs(int(m[3]) - int(m[4])) + 1
        found.append((m[1], m[5].lstrip("\\"), width))
    if not found:
        fail(f"no ports found in module {top}")
    return found


def testbench(top, port_list):
    inputs = [p for p in port_list if p[0] == "input"]
    outputs = [p for p in port_list if p[0] == "output"]
    clocks = [name for _, name, _ in inputs if name in CLOCKS]
    resets = [name for _, name, _ in inputs if RESET.match(name)]
    if not clocks or not resets:
        fail(f"{top}: no clock or reset port recognised")
    lines = ["`timescale 1ps/1ps", "module lbn_gls_reset_tb;"]
    for direction, name, width in port_list:
        kind = "wire" if direction == "output" else "reg"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines.append(f"  {top} dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, name, _ in port_list))
    lines.append("  );")
    for name in clocks:
        half = CLOCKS[name] // 2
        lines.append(f"  initial begin {name} = 1'b0; forever #{half} {name} = ~{name}; end")
    lines.append("  integer cycle;")
    lines.append("  integer unknown;")
    lines.append("  initial begin")
    for _, name, width in inputs:
        if name in clocks:
            continue
        value = "1'b0" if name in resets else f"{width}'d0"
        lines.append(f"    {name} = {value};")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge {clocks[0]});")
    for name in resets:
        lines.append(f"    {name} = 1'b1;")
    lines.append("    unknown = 0;")
    lines.append(f"    for (cycle = 0; cycle < {RUN_CYCLES}; cycle = cycle + 1) begin")
    lines.append(f"      @(negedge {clocks[0]});")
    lines.append("      if (cycle >= 8) begin")
    for _, name, _ in outputs:
        if CONTROL.search(name):
            lines.append(f"        if (^{name} === 1'bx) begin unknown = unknown + 1; "
                         f"$display(\"X on {name} at cycle %0d: %b\", cycle, {name}); end")
    lines.append("      end")
    lines.append("    end")
    checked = sum(1 for _, name, _ in outputs if CONTROL.search(name))
    lines.append(f"    $display(\"checked {checked} control outputs of {len(outputs)} "
                 f"over {RUN_CYCLES - 8} cycles after reset\");")
    for _, name, _ in outputs:
        if not CONTROL.search(name):
            lines.append(f"    if (^{name} === 1'bx) $display(\"note: X on data output {name}\");")
    lines.append("    if (unknown == 0) $display(\"PASS\"); else $display(\"FAIL %0d\", unknown);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    if checked == 0:
        fail(f"{top}: no control output recognised")
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) != 5:
        fail("usage: gls_reset.py <netlist> <top> <cell model folder> <work folder>")
    netlist, top, cells, work = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3]), Path(sys.argv[4])
    if not netlist.is_file():
        fail(f"missing netlist {netlist}")
    work.mkdir(parents=True, exist_ok=True)
    tb = work / "lbn_gls_reset_tb.v"
    tb.write_text(testbench(top, ports(netlist, top)))
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    macros = sorted(Path(__file__).resolve().parent.parent.glob("dv/macro/*.sv"))
    sim = work / "sim.vvp"
    build = ["iverilog", "-g2012", "-gno-specify", "-o", str(sim), "-s", "lbn_gls_reset_tb",
             str(tb), str(netlist)] + [str(m) for m in models + macros]
    result = subprocess.run(build, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        fail("iverilog failed")
    result = subprocess.run(["vvp", "-n", str(sim)], capture_output=True, text=True)
    print(result.stdout, end="")
    if result.returncode != 0 or "PASS" not in result.stdout.splitlines():
        fail(f"{top}: control outputs unknown after reset")


if __name__ == "__main__":
    main()
