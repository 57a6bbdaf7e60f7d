#!/usr/bin/env python3
"""Summarize pre-placement timing by unit."""

import re
import sys
from collections import defaultdict
from pathlib import Path

UNIT = re.compile(r"u_(mmio|rdret|regs|irq|tick|wcb|tx|cpl|rx|contain)\b")
ENDPOINT = re.compile(r"^(\S+)\s+\([^)]*\)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+\((?:VIOLATED|MET)\)")
CELL = re.compile(r"^\s*(\\\S+|\w+)\s+(\\\S+|\S+)\s*\(")
MODULE = re.compile(r"^\s*module\s+(\\\S+|\w+)")
MODULE_UNIT = re.compile(r"odr_(\w+?)\$")
KEYWORDS = ("module", "input", "output", "inout", "wire", "assign", "reg")


def unit_of(name):
    match = UNIT.search(name.replace("\\", ""))
    return match.group(1) if match else "top"


def main(timing_log, netlist):
    text = Path(timing_log).read_text()
    for key in ("wns", "tns", "worst slack"):
        if not re.search(rf"^{key} ", text, re.M):
            sys.exit(f"report: '{key}' missing from {timing_log}")

    # Read endpoint slacks
    worst = defaultdict(lambda: float("inf"))
    failing = defaultdict(int)
    section = text.split("timing: endpoints", 1)[1].split("timing: cell count", 1)[0]
    parsed = 0
    for line in section.splitlines():
        match = ENDPOINT.match(line)
        if not match or match.group(1) in ("Endpoint",):
            continue
        unit = unit_of(match.group(1))
        slack = float(match.group(4))
        worst[unit] = min(worst[unit], slack)
        failing[unit] += slack < 0
        parsed += 1
    if not parsed:
        sys.exit("report: no endpoint parsed")

    # Count cells per unit: each unit is kept as a module of its own (syn/config.mk)
    lines = Path(netlist).read_text().splitlines()
    modules = {m.group(1).lstrip("\\") for m in map(MODULE.match, lines) if m}
    cells = defaultdict(int)
    unit = "top"
    for line in lines:
        match = MODULE.match(line)
        if match:
            name = match.group(1).lstrip("\\")
            found = MODULE_UNIT.match(name)
            unit = found.group(1) if found else "top"
            continue
        match = CELL.match(line)
        if match and match.group(1) not in KEYWORDS and match.group(1).lstrip("\\") not in modules:
            cells[unit] += 1
    if len(cells) < 2:
        sys.exit(f"report: no unit module found in {netlist}")

    print(re.search(r"^wns .*$", text, re.M).group(0))
    print(re.search(r"^tns .*$", text, re.M).group(0))
    print(f"cells {sum(cells.values())}")
    print(f"{'unit':10} {'cells':>10} {'worst slack ps':>15} {'failing endpoints':>18}")
    for unit in sorted(set(worst) | set(cells)):
        slack = f"{worst[unit]:15.1f}" if unit in worst else f"{'none':>15}"
        print(f"{unit:10} {cells[unit]:10} {slack} {failing[unit]:18}")


if __name__ == "__main__":
    main(*sys.argv[1:3])
