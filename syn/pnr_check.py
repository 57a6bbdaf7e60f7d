#!/usr/bin/env python3
"""Check the layout figures of one unit."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    sys.exit(f"pnr_check: FAIL {message}")


def main(unit, report_log, drc_report):
    if not Path(report_log).is_file():
        fail(f"{unit}: {report_log} missing")
    text = Path(report_log).read_text()
    figures = {}

    # Take the worst path group slack under each corner's heading
    for check in ("setup", "hold"):
        for corner in CORNERS:
            match = re.search(rf"^pnr: {check} {corner}\n(.*?)(?=^pnr: )", text, re.M | re.S)
            slacks = [float(group) for group in re.findall(r"^\S+\s+(-?[0-9.]+)$", match.group(1), re.M)] if match else []
            if not slacks:
                fail(f"{unit}: no {check} slack at {corner} in {report_log}")
            figures[f"{check} {corner}"] = min(slacks)

    for key in ("unrouted nets", "cells"):
        match = re.search(rf"^pnr: {key} (\d+)$", text, re.M)
        if not match:
            fail(f"{unit}: no '{key}' line in {report_log}")
        figures[key] = int(match.group(1))
    match = re.search(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization", text, re.M)
    if not match:
        fail(f"{unit}: no design area in {report_log}")
    area, utilization = float(match.group(1)), float(match.group(2))

    # Count the router's violations, one 'violation type' line each
    if not Path(drc_report).is_file():
        fail(f"{unit}: router DRC report {drc_report} missing")
    figures["drc"] = sum(line.startswith("violation type") for line in Path(drc_report).read_text().splitlines())

    print(f"pnr_check: {unit} cells {figures['cells']} area {area:.1f} um2 ({utilization:.0f}%)")
    for corner in CORNERS:
        print(f"pnr_check: {unit} {corner} setup {figures['setup ' + corner]:.1f} ps hold {figures['hold ' + corner]:.1f} ps")
    print(f"pnr_check: {unit} router DRC {figures['drc']} unrouted nets {figures['unrouted nets']}")

    failed = [key for key in figures if key.startswith(("setup", "hold")) and figures[key] < 0]
    failed += [key for key in ("drc", "unrouted nets") if figures[key]]
    if failed:
        fail(f"{unit}: " + ", ".join(failed))
    print(f"pnr_check: {unit} PASS")


if __name__ == "__main__":
    if len(sys.argv) != 4:
        sys.exit("usage: pnr_check.py UNIT REPORT_LOG DRC_REPORT")
    main(*sys.argv[1:])
