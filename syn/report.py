#!/usr/bin/env python3
"""Summarize pre-placement timing by unit."""

import re
import sys
from collections import defaultdict
from pathlib import Path

UNIT = re.compile(r"u_(mmio|rdret|regs|irq|tick|wcb|tx|cpl|rx|contain)\b")
ENDPOINT = re.compile(r"^(\S+)\s+\([^)]*\)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+\((?:VIOLATED|MET)\)")
CELL = re.compile(r"^\s*(\w+)\s+(\\\S+|\S+)\s*\(")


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

    # Count cells, which lose their unit names in mapping, so only the total is given
    cells = 0
    for line in Path(netlist).read_text().splitlines():
        match = CELL.match(line)
        if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
            cells += 1

    print(re.search(r"^wns .*$", text, re.M).group(0))
    print(re.search(r"^tns .*$", text, re.M).group(0))
    print(f"cells {cells}")
    print(f"{'unit':10} {'worst slack ps':>15} {'failing endpoints':>18}")
    for unit in sorted(worst):
        print(f"{unit:10} {worst[unit]:15.1f} {failing[unit]:18}")


if __name__ == "__main__":
    main(*sys.argv[1:3])
