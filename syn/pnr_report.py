#!/usr/bin/env python3
"""Summary and sign-off check of one unit layout from the flow's reports."""
import json
import re
import sys
from pathlib import Path

SLACK = re.compile(
    r"^(WC|BC) +(\S+) +(setup|hold) +(internal|port|crossing) +(none|-?\d+\.\d+)(  \S+ -> \S+)?$")
DESIGN = re.compile(r"^design (\S+) stage (\S+) cells (\d+) macros (\d+)$")
MACRO = re.compile(r"^macro (\S+) (\d+)$")
NETS = re.compile(r"^nets (\d+) unrouted (\d+)$")


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def metric(path, key):
    if not path.is_file():
        fail(f"missing report {path}")
    data = json.loads(path.read_text())
    if key not in data:
        fail(f"{path.name} has no {key}")
    return data[key]


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py <work home> <unit>")
    home = Path(sys.argv[1])
    unit = sys.argv[2]
    logs = home / "logs/asap7" / unit / "base"
    reports = home / "reports/asap7" / unit / "base"

    # flow metrics
    final = logs / "6_report.json"
    area = metric(final, "finish__design__instance__area")
    util = metric(final, "finish__design__instance__utilization")
    drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")

    # timing report of the routed design
    timing = reports / "lbn_timing_6_final.rpt"
    if not timing.is_file():
        fail(f"missing report {timing}")
    design = None
    nets = None
    macros = {}
    slack = {}
    for line in timing.read_text().splitlines():
        if not line.strip():
            continue
        if m := DESIGN.match(line):
            design = (m[1], m[2], int(m[3]), int(m[4]))
        elif m := MACRO.match(line):
            macros[m[1]] = int(m[2])
        elif m := NETS.match(line):
            nets = (int(m[1]), int(m[2]))
        elif m := SLACK.match(line):
            value = None if m[5] == "none" else float(m[5])
            slack[(m[1], m[2], m[3], m[4])] = value
        else:
            fail(f"cannot parse line of {timing.name}: {line}")
    if design is None or design[0] != unit or design[1] != "6_final":
        fail(f"{timing.name} has no design line for {unit} at 6_final")
    if nets is None:
        fail(f"{timing.name} has no routed net count")
    clocks = sorted({key[1] for key in slack})
    if not clocks:
        fail(f"{timing.name} has no slack lines")
    for clock in clocks:
        for corner in ("WC", "BC"):
            for check in ("setup", "hold"):
                for kind in ("internal", "port"):
                    if (corner, clock, check, kind) not in slack:
                        fail(f"{timing.name} has no {corner} {clock} {check} {kind} line")
            # a unit with more than one clock is checked on its crossing bounds as well
            if len(clocks) > 1 and (corner, clock, "setup", "crossing") not in slack:
                fail(f"{timing.name} has no {corner} {clock} setup crossing line")

    # summary
    print(f"unit {unit}")
    print(f"cells {design[2]}  macros {design[3]}"
          + "".join(f"  {name} {count}" for name, count in sorted(macros.items())))
    print(f"area {area:.1f} um2  utilization {100 * util:.1f}%")
    print(f"nets {nets[0]}  unrouted {nets[1]}  router DRC violations {drc}")
    for corner in ("WC", "BC"):
        for clock in clocks:
            for check in ("setup", "hold"):
                values = [slack[(corner, clock, check, kind)] for kind in ("internal", "port")]
                text = ["none" if v is None else f"{v:.1f}" for v in values]
                print(f"{corner} {clock:<9} {check:<5} internal {text[0]:>8}  port {text[1]:>8}")
            if len(clocks) > 1:
                value = slack[(corner, clock, "setup", "crossing")]
                text = "none" if value is None else f"{value:.1f}"
                print(f"{corner} {clock:<9} setup crossing {text:>8}")

    # sign-off
    misses = []
    if nets[1]:
        misses.append(f"{nets[1]} unrouted nets")
    if drc:
        misses.append(f"{drc} DRC violations")
    for key, value in sorted(slack.items()):
        if value is not None and value < 0:
            misses.append(f"{' '.join(key)} slack {value:.1f} ps")
    if misses:
        print("sign-off not met: " + ", ".join(misses))
        sys.exit(2)
    print("sign-off met")


main()
