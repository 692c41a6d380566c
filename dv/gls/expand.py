#!/usr/bin/env python3
"""Writes a netlist with every standard cell replaced by the statements of its functional model."""
import re
import sys
from collections import OrderedDict
from pathlib import Path

IDENTIFIER = re.compile(r"(?<!['\w\\])[A-Za-z_]\w*")
INSTANCE = re.compile(r"^  (\w+) (\\\S+ |\S+) \(\n(.*?)\n  \);\n", re.M | re.S)
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")


def fail(message):
    print(f"gls expand: {message}")
    sys.exit(1)


def read_models(path):
    models = {}
    for m in re.finditer(r"^module (\w+) \(([^)]*)\);\n(.*?)^endmodule", path.read_text(), re.M | re.S):
        model = {"inputs": [], "outputs": [], "defs": OrderedDict(), "state": None, "events": None,
                 "body": [], "latch": None}
        lines = m[3].splitlines()
        index = 0
        while index < len(lines):
            line = lines[index].strip()
            index += 1
            if match := re.match(r"(input|output) (\w+);$", line):
                model[f"{match[1]}s"].append(match[2])
            elif match := re.match(r"reg (\w+);$", line):
                model["state"] = match[1]
            elif match := re.match(r"(?:wire|assign) (\w+) = (.*);$", line):
                model["defs"][match[1]] = match[2]
            elif match := re.match(r"always @\((.*)\)$", line):
                model["events"] = [event.split() for event in match[1].split(" or ")]
                while index < len(lines) and lines[index].startswith("    "):
                    model["body"].append(lines[index].strip())
                    index += 1
            elif match := re.match(r"always_latch if \((.*)\) (\w+) = (.*);$", line):
                model["latch"] = (match[1], match[3])
            elif line:
                fail(f"model {m[1]}: cannot read {line!r}")
        models[m[1]] = model
    if not models:
        fail(f"no model in {path}")
    return models


def substitute(text, model, pins, state):
    def replace(match):
        name = match[0]
        if name in pins:
            return pins[name]
        if name == model["state"]:
            return state
        if name in model["defs"]:
            return f"({substitute(model['defs'][name], model, pins, state)})"
        if name in model["inputs"]:
            fail(f"input {name} not connected")
        return name
    return IDENTIFIER.sub(replace, text)


def event(edge, name, model, pins):
    # posedge of an inverted pin is the negedge of its net
    definition = model["defs"].get(name, name)
    inverted = re.fullmatch(r"~(\w+)", definition)
    pin = inverted[1] if inverted else definition
    if pin not in model["inputs"] or edge != "posedge":
        fail(f"event {edge} {name} ({definition}) not expanded")
    if pin not in pins:
        fail(f"clock or reset pin {pin} not connected")
    if inverted:
        return f"negedge {pins[pin].strip()} "
    return f"posedge {pins[pin].strip()} "


def expand_module(body, models, counts):
    groups = OrderedDict()
    states = []

    def replace(match):
        cell, name, connections = match[1], match[2], match[3]
        if cell not in models:
            return match[0]
        model = models[cell]
        pins = {}
        for line in connections.splitlines():
            pin = PIN.match(line)
            if not pin:
                fail(f"{name}: cannot read connection {line!r}")
            if pin[2].strip():
                pins[pin[1]] = pin[2]
        counts[cell] = counts.get(cell, 0) + 1
        state = None
        out = []
        if model["state"]:
            state = f"lbn_state_{len(states)}"
            states.append(state)
        if model["events"]:
            key = " or ".join(event(edge, signal, model, pins) for edge, signal in model["events"])
            statement = " ".join(substitute(line, model, pins, state) for line in model["body"])
            groups.setdefault(key, []).append(statement)
        if model["latch"]:
            enable, data = model["latch"]
            out.append(f"  always_latch if ({substitute(enable, model, pins, state)}) {state} = "
                       f"{substitute(data, model, pins, state)};\n")
        for output in model["outputs"]:
            if output in pins:
                out.append(f"  assign {pins[output]} = {substitute(model['defs'][output], model, pins, state)};\n")
        return "".join(out)

    text = INSTANCE.sub(replace, body)
    declarations = "".join(f"  reg {state};\n" for state in states)
    processes = "".join(f"  always @({key}) begin\n" + "".join(f"    {s}\n" for s in statements) +
                        "  end\n" for key, statements in groups.items())
    return declarations + text + processes


def main():
    if len(sys.argv) != 4:
        fail("usage: expand.py <models .v> <netlist> <output>")
    models = read_models(Path(sys.argv[1]))
    text = Path(sys.argv[2]).read_text()
    text = re.sub(r"^\s*\(\*.*?\*\)\n", "", text, flags=re.M)
    counts = {}
    out = []
    position = 0
    for m in re.finditer(r"^(module .*?\);\n)(.*?)^(endmodule\n)", text, re.M | re.S):
        out.append(text[position:m.start()])
        out.append(m[1] + expand_module(m[2], models, counts) + m[3])
        position = m.end()
    out.append(text[position:])
    result = "".join(out)
    left = sorted(set(re.findall(r"^  (\w+_ASAP7_75t_[RLS]\w*) ", result, re.M)))
    if left:
        fail(f"cells left unexpanded: {' '.join(left)}")
    Path(sys.argv[3]).write_text(result)
    print(f"gls expand: {sum(counts.values())} cells of {len(counts)} types expanded")


main()
