#!/usr/bin/env python3
"""Functional Verilog models of the ASAP7 cells, written from the liberty function attributes."""
import gzip
import re
import sys
from pathlib import Path

LIBRARIES = ["asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
             "asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
             "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz",
             "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
             "asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib"]
TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!()*&+|^'])")
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")


def fail(message):
    print(f"asap7_cells: {message}")
    sys.exit(1)


def expression(text):
    tokens = TOKEN.findall(text)
    if "".join(tokens) != re.sub(r"\s+", "", text):
        fail(f"cannot read function {text!r}")
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    # precedence: ' and ! bind tightest, then and, xor, or
    def primary():
        token = take()
        if token == "!":
            return f"~{primary()}"
        if token == "(":
            inner = disjunction()
            if take() != ")":
                fail(f"unbalanced function {text!r}")
            value = inner if wrapped(inner) else f"({inner})"
        elif token in ("0", "1"):
            value = f"1'b{token}"
        elif token is not None and re.match(r"[A-Za-z_]", token):
            value = token
        else:
            fail(f"cannot read function {text!r}")
        while peek() == "'":
            take()
            value = f"~{value}"
        return value

    def conjunction():
        terms = [primary()]
        while peek() in ("*", "&") or (peek() is not None and (peek() in "(!" or re.match(r"\w", peek()))):
            if peek() in ("*", "&"):
                take()
            terms.append(primary())
        return " & ".join(terms) if len(terms) == 1 else "(" + " & ".join(terms) + ")"

    def exclusive():
        terms = [conjunction()]
        while peek() == "^":
            take()
            terms.append(conjunction())
        return terms[0] if len(terms) == 1 else "(" + " ^ ".join(terms) + ")"

    def disjunction():
        terms = [exclusive()]
        while peek() in ("+", "|"):
            take()
            terms.append(exclusive())
        return terms[0] if len(terms) == 1 else "(" + " | ".join(terms) + ")"

    result = disjunction()
    if position != len(tokens):
        fail(f"trailing tokens in function {text!r}")
    return result


def wrapped(text):
    if not text.startswith("("):
        return False
    depth = 0
    for index, char in enumerate(text):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth == 0:
            return index == len(text) - 1
    return False


def read_cells(path):
    opener = gzip.open if path.suffix == ".gz" else open
    cells = []
    stack = []
    cell = None
    pin = None
    with opener(path, "rt") as handle:
        for line in handle:
            group = GROUP.match(line)
            if group:
                kind, name = group[1], group[2].strip().strip('"')
                if kind == "cell" and len(stack) == 1:
                    cell = {"name": name, "pins": [], "state": None, "gating": False}
                    cells.append(cell)
                elif cell is not None and kind == "pin" and len(stack) == 2:
                    pin = {"name": name, "direction": None, "function": None}
                    cell["pins"].append(pin)
                elif cell is not None and kind in ("ff", "latch", "statetable") and len(stack) == 2:
                    cell["state"] = {"kind": kind, "vars": [v.strip().strip('"') for v in name.split(",")]}
                stack.append(kind)
            elif cell is not None:
                attribute = ATTRIBUTE.match(line)
                if attribute and len(stack) == 3 and stack[2] == "pin" and pin is not None:
                    if attribute[1] in ("direction", "function", "state_function"):
                        pin[attribute[1]] = attribute[2].strip()
                elif attribute and len(stack) == 3 and stack[2] in ("ff", "latch"):
                    cell["state"][attribute[1]] = attribute[2].strip()
                elif attribute and len(stack) == 2 and attribute[1] == "clock_gating_integrated_cell":
                    cell["gating"] = attribute[2].strip()
            for _ in range(line.count("}") - (line.count("{") - (1 if group else 0))):
                if stack:
                    stack.pop()
                if len(stack) < 3:
                    pin = None
                if len(stack) < 2:
                    cell = None
    return cells


def preset_value(setting, state_name):
    # clear_preset_var: L, H, N (no change), T (toggle), X
    return {"L": "1'b0", "H": "1'b1"}.get(setting, "1'bx")


def model(cell):
    pins = [p for p in cell["pins"] if p["direction"] in ("input", "output")]
    inputs = [p["name"] for p in pins if p["direction"] == "input"]
    outputs = [p for p in pins if p["direction"] == "output"]
    ports = ", ".join([p["name"] for p in outputs] + inputs)
    lines = [f"module {cell['name']} ({ports});"]
    for p in outputs:
        lines.append(f"  output {p['name']};")
    for name in inputs:
        lines.append(f"  input {name};")
    state = cell["state"]
    functions = " ".join(p["function"] or "" for p in outputs)
    if cell["gating"]:
        if cell["gating"] != "latch_posedge_precontrol" or set(inputs) != {"CLK", "ENA", "SE"}:
            fail(f"{cell['name']}: clock gate {cell['gating']} not modelled")
        # enable latch transparent while the clock is low, by hand from the statetable
        lines += ["  reg IQ;",
                  "  always_latch if (!CLK) IQ = ENA | SE;",
                  "  assign GCLK = CLK & IQ;"]
    elif state and state["kind"] == "ff":
        stored, inverse = state["vars"]
        clocked = expression(state["clocked_on"])
        lines.append(f"  reg {stored};")
        if re.search(rf"\b{inverse}\b", functions):
            lines.append(f"  wire {inverse} = ~{stored};")
        lines.append(f"  wire clock = {clocked};")
        events = ["posedge clock"]
        if "clear" in state:
            lines.append(f"  wire clear = {expression(state['clear'])};")
            events.append("posedge clear")
        if "preset" in state:
            lines.append(f"  wire preset = {expression(state['preset'])};")
            events.append("posedge preset")
        lines.append(f"  always @({' or '.join(events)})")
        branch = "if"
        if "clear" in state and "preset" in state:
            value = preset_value(state.get("clear_preset_var1"), stored)
            lines.append(f"    if (clear && preset) {stored} <= {value};")
            branch = "else if"
        if "clear" in state:
            lines.append(f"    {branch} (clear) {stored} <= 1'b0;")
            branch = "else if"
        if "preset" in state:
            lines.append(f"    {branch} (preset) {stored} <= 1'b1;")
        lines.append(f"    {'else ' if len(events) > 1 else ''}{stored} <= {expression(state['next_state'])};")
    elif state and state["kind"] == "latch":
        stored, inverse = state["vars"]
        if "clear" in state or "preset" in state:
            fail(f"{cell['name']}: latch with clear or preset not modelled")
        lines.append(f"  reg {stored};")
        if re.search(rf"\b{inverse}\b", functions):
            lines.append(f"  wire {inverse} = ~{stored};")
        lines.append(f"  always_latch if ({expression(state['enable'])}) {stored} = "
                     f"{expression(state['data_in'])};")
    elif state:
        fail(f"{cell['name']}: {state['kind']} not modelled")
    for p in outputs:
        function = p["function"] or p.get("state_function")
        if cell["gating"]:
            continue
        if function is None:
            fail(f"{cell['name']}: output {p['name']} has no function")
        lines.append(f"  assign {p['name']} = {expression(function)};")
    lines.append("endmodule")
    return "\n".join(lines)


def main():
    if len(sys.argv) != 3:
        fail("usage: asap7_cells.py <platform lib/NLDM folder> <output .v>")
    folder, output = Path(sys.argv[1]), Path(sys.argv[2])
    text = ["// generated by dv/gls/asap7_cells.py from the ASAP7 RVT TT liberty files, do not edit",
            "// " + " ".join(LIBRARIES),
            "`timescale 1ps/1ps"]
    count = 0
    for name in LIBRARIES:
        path = folder / name
        if not path.is_file():
            fail(f"missing liberty file {path}")
        for cell in read_cells(path):
            text += ["", model(cell)]
            count += 1
    if count == 0:
        fail("no cell read")
    output.write_text("\n".join(text) + "\n")
    print(f"asap7_cells: {count} cells written to {output}")


main()
