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


def read_netlist(netlists):
    """Give each module's own cells and the modules it instantiates."""
    lines = [line for netlist in netlists for line in Path(netlist).read_text().splitlines()]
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


def top_module(netlist):
    """Give the one module of a netlist that no other module in it instantiates."""
    modules, _, children = read_netlist([netlist])
    tops = modules - {child for kids in children.values() for child in kids}
    if len(tops) != 1:
        sys.exit(f"report: {len(tops)} top modules in {netlist}")
    return tops.pop()


def read_areas(stats):
    """Give each module's own area from the synthesis statistics."""
    areas = {}
    for stat in stats:
        for line in Path(stat).read_text().splitlines():
            match = STAT_AREA.match(line)
            if match:
                areas[match.group(1)] = float(match.group(2))
    return areas


def read_timing(timing_log):
    """Give the summary lines and the endpoint slacks of one timing log."""
    text = Path(timing_log).read_text()
    summary = {}
    for key in ("wns", "tns", "worst slack"):
        match = re.search(rf"^{key} .*$", text, re.M)
        if not match:
            sys.exit(f"report: '{key}' missing from {timing_log}")
        summary[key] = match.group(0)
    if "timing: endpoints" not in text or "timing: done" not in text:
        sys.exit(f"report: endpoint section missing from {timing_log}")
    section = text.split("timing: endpoints", 1)[1].split("\ntiming: ", 1)[0]
    slacks = []
    for line in section.splitlines():
        match = ENDPOINT.match(line)
        if match and match.group(1) != "Endpoint":
            slacks.append((match.group(1), float(match.group(4))))
    if not slacks:
        sys.exit(f"report: no endpoint parsed in {timing_log}")
    return summary, slacks


def main(design, blocks):
    # Read endpoint slacks. A black-box block's own endpoints are counted only inside its
    # units, because its ports are timed at the top against its model.
    worst = defaultdict(lambda: float("inf"))
    failing = defaultdict(int)
    summary, slacks = read_timing(design[0])
    block_summaries = []
    for block in blocks:
        block_summary, block_slacks = read_timing(block[0])
        block_summaries.append((top_module(block[1]), block_summary))
        slacks += [(name, slack) for name, slack in block_slacks if unit_of(name) != "top"]
    for name, slack in slacks:
        unit = unit_of(name)
        worst[unit] = min(worst[unit], slack)
        failing[unit] += slack < 0

    # Add up cells and area per unit over every instance of each kept module (syn/config.mk), so
    # that a module shared by several ports counts once per port
    netlists = [design[1]] + [block[1] for block in blocks]
    stats = [design[2]] + [block[2] for block in blocks]
    modules, own_cells, children = read_netlist(netlists)
    areas = read_areas(stats)
    missing = [module for module in modules if module not in areas]
    if missing:
        sys.exit(f"report: no area for {missing[0]} in {' '.join(stats)}")
    top = top_module(design[1])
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

    add(top, "top", 1)
    if len(cells) < 2:
        sys.exit(f"report: no unit module found in {design[1]}")

    print(summary["wns"])
    print(summary["tns"])
    for name, block_summary in block_summaries:
        print(f"{name} {block_summary['wns']}")
        print(f"{name} {block_summary['tns']}")
    print(f"cells {sum(cells.values())}")
    print(f"area {sum(area.values()):.1f} um2")
    print(f"{'unit':10} {'cells':>10} {'area um2':>10} {'worst slack ps':>15} {'failing endpoints':>18}")
    for unit in sorted(set(worst) | set(cells)):
        slack = f"{worst[unit]:15.1f}" if unit in worst else f"{'none':>15}"
        print(f"{unit:10} {cells[unit]:10} {area[unit]:10.1f} {slack} {failing[unit]:18}")


if __name__ == "__main__":
    args = sys.argv[1:]
    if not args or len(args) % 3:
        sys.exit("usage: report.py TIMING_LOG NETLIST SYNTH_STAT [BLOCK_TIMING_LOG BLOCK_NETLIST BLOCK_SYNTH_STAT]...")
    runs = [args[index:index + 3] for index in range(0, len(args), 3)]
    main(runs[0], runs[1:])
