#!/usr/bin/env python3
"""Summarize pre-placement timing by unit."""

import re
import sys
from collections import defaultdict
from pathlib import Path

UNITS = ("mmio", "rdret", "regs", "irq", "tick", "wcb", "tx", "cpl", "rx", "contain")
UNIT = re.compile(r"u_(" + "|".join(UNITS) + r")\b")
ENDPOINT = re.compile(r"^(\S+)\s+\([^)]*\)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+\((?:VIOLATED|MET)\)")
CELL = re.compile(r"^\s*(\\\S+|\w+)\s+(\\\S+|\S+)\s*\(")
MODULE = re.compile(r"^\s*module\s+(\\\S+|\w+)")
MODULE_UNIT = re.compile(r"odr_(\w+?)\$")
STAT_AREA = re.compile(r"^\s*Chip area for module '\\?(\S+)': ([0-9.]+)$")
KEYWORDS = ("module", "input", "output", "inout", "wire", "assign", "reg")


def unit_of(name):
    match = UNIT.search(name.replace("\\", ""))
    return match.group(1) if match else "top"


def read_netlist(netlist):
    """Give each module's own cells and the modules it instantiates."""
    lines = Path(netlist).read_text().splitlines()
    modules = {m.group(1).lstrip("\\") for m in map(MODULE.match, lines) if m}
    cells = defaultdict(int)
    children = defaultdict(lambda: defaultdict(int))
    module = None
    for line in lines:
        match = MODULE.match(line)
        if match:
            module = match.group(1).lstrip("\\")
            continue
        match = CELL.match(line)
        if not match or match.group(1) in KEYWORDS:
            continue
        kind = match.group(1).lstrip("\\")
        if kind in modules:
            children[module][kind] += 1
        else:
            cells[module] += 1
    return modules, cells, children


def read_areas(stat):
    """Give each module's own area from the synthesis statistics."""
    areas = {}
    for line in Path(stat).read_text().splitlines():
        match = STAT_AREA.match(line)
        if match:
            areas[match.group(1)] = float(match.group(2))
    return areas


def main(timing_log, netlist, stat):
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

    # Add up cells and area per unit over every instance of each kept module (syn/config.mk), so
    # that a module shared by several ports counts once per port
    modules, own_cells, children = read_netlist(netlist)
    areas = read_areas(stat)
    missing = [module for module in modules if module not in areas]
    if missing:
        sys.exit(f"report: no area for {missing[0]} in {stat}")
    tops = modules - {child for kids in children.values() for child in kids}
    if len(tops) != 1:
        sys.exit(f"report: {len(tops)} top modules in {netlist}")
    cells = defaultdict(int)
    area = defaultdict(float)

    def add(module, unit, count):
        found = MODULE_UNIT.match(module)
        if found and found.group(1) in UNITS:
            unit = found.group(1)
        cells[unit] += count * own_cells[module]
        area[unit] += count * areas[module]
        for child, instances in children[module].items():
            add(child, unit, count * instances)

    add(tops.pop(), "top", 1)
    if len(cells) < 2:
        sys.exit(f"report: no unit module found in {netlist}")

    print(re.search(r"^wns .*$", text, re.M).group(0))
    print(re.search(r"^tns .*$", text, re.M).group(0))
    print(f"cells {sum(cells.values())}")
    print(f"area {sum(area.values()):.1f} um2")
    print(f"{'unit':10} {'cells':>10} {'area um2':>10} {'worst slack ps':>15} {'failing endpoints':>18}")
    for unit in sorted(set(worst) | set(cells)):
        slack = f"{worst[unit]:15.1f}" if unit in worst else f"{'none':>15}"
        print(f"{unit:10} {cells[unit]:10} {area[unit]:10.1f} {slack} {failing[unit]:18}")


if __name__ == "__main__":
    if len(sys.argv) != 4:
        sys.exit("usage: report.py TIMING_LOG NETLIST SYNTH_STAT")
    main(*sys.argv[1:])
