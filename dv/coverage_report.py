#!/usr/bin/env python3
# RTL coverage report

import argparse
import json
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
TARGET = 90.0

# Test plan tables in the verification document, each under its own heading
PLAN = REPO / "doc" / "verification.rst"
GROUP_SECTION = "Cover points and cover properties"
GROUP_HEADER = ["Group", "Bins", "Sampled in"]
UNREACHED_SECTION = "Cover properties that never fire"
UNREACHED_HEADER = ["Cover property", "Reason"]

# Folders under rtl/ that make up each unit
UNITS = {
    "mmio": ["mmio"],
    "wcb": ["wcb"],
    "tx": ["tx"],
    "cpl": ["cpl"],
    "rx": ["rx"],
    "contain": ["contain"],
    "regs": ["regs"],
    "lib": ["lib", "pkg", "if"],
    "top": ["top"],
}

FUNCTION = re.compile(r"^\s*function\b")
END_FUNCTION = re.compile(r"\bendfunction\b")
RETURN = re.compile(r"\breturn\b")


def early_returns(lines):
    """Line numbers of every function body that returns from more than one place."""
    found = set()
    start = None
    for number, text in enumerate(lines, 1):
        if FUNCTION.search(text):
            start = number
        elif start and END_FUNCTION.search(text):
            body = range(start, number + 1)
            if sum(bool(RETURN.search(lines[index - 1])) for index in body) > 1:
                found.update(body)
            start = None
    return found


# Points left out of the figures, each as a rule that finds its lines in a source and the reason
EXCLUSIONS = [
    ("functions that return from more than one place", early_returns,
     "Verilator 5.052 does not count a case item or if arm that ends in a return inside a function, which "
     "read zero in every cycle in which it ran in a small example"),
]

# Units that hold only instances and plain assigns, which carry no line or branch points
STRUCTURAL = {"top"}

POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")


def parse(path):
    """Read a Verilator coverage data file into a list of (fields, count)."""
    points = []
    for line in path.read_text().splitlines():
        match = POINT.match(line)
        if not match:
            if line.startswith("C "):
                sys.exit(f"coverage: cannot parse a point of {path}: {line[:120]}")
            continue
        fields = dict(item.split("\x02", 1) for item in match["key"].split("\x01") if item)
        points.append((fields, int(match["count"])))
    return points


def repo_path(name):
    path = Path(name)
    if not path.is_absolute():
        return None
    try:
        return path.resolve().relative_to(REPO).as_posix()
    except ValueError:
        return None


def find_data(sim):
    """Return every coverage file of the last test run, failing on missing or stale data."""
    results = sorted({path.parent for pattern in ("**/*.result.xml", "**/results.xml") for path in sim.glob(pattern)})
    if not results:
        sys.exit(f"coverage: no test results under {sim}, run make test first")
    sources = [path for path in (REPO / "rtl").rglob("*.sv")]
    sources += [*(REPO / "dv" / "checkers").glob("*.sv"), REPO / "dv" / "tb" / "odr_tb.sv"]
    newest_source = max(sources, key=lambda path: path.stat().st_mtime)
    files = []
    for folder in results:
        data = folder / "coverage.dat"
        if not data.exists():
            sys.exit(f"coverage: {folder} has test results but no coverage.dat, run make test")
        build = next((parent for parent in data.parents if (parent / "Vtop.mk").exists()), None)
        binary = build and next((path for path in build.iterdir() if path.is_file() and os.access(path, os.X_OK)), None)
        if binary is None:
            sys.exit(f"coverage: no simulator binary above {data}")
        stamp = data.stat().st_mtime
        if stamp < binary.stat().st_mtime:
            sys.exit(f"coverage: {data} is older than its simulator {binary}, run make test")
        if stamp < newest_source.stat().st_mtime:
            sys.exit(f"coverage: {newest_source.relative_to(REPO)} is newer than {data}, run make test")
        files.append(data)
    return files


def merge(files, output):
    output.mkdir(parents=True, exist_ok=True)
    merged = output / "merged.dat"
    listing = output / "inputs.txt"
    listing.write_text("".join(f"{path}\n" for path in files))
    print(f"coverage: merging {len(files)} data files with verilator_coverage", flush=True)
    command = ["verilator_coverage", "--write", str(merged), *map(str, files)]
    subprocess.run(command, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(output / "annotated"), "--annotate-min", "1", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    return merged


def source_lines(path, cache={}):
    if path not in cache:
        cache[path] = (REPO / path).read_text().splitlines()
    return cache[path]


def source_line(path, number):
    lines = source_lines(path)
    return lines[number - 1].strip() if 0 < number <= len(lines) else ""


def excluded(path, number, cache={}):
    for name, rule, _ in EXCLUSIONS:
        if (path, name) not in cache:
            cache[(path, name)] = rule(source_lines(path))
        if number in cache[(path, name)]:
            return name
    return None


def unit_of(path):
    folder = path.split("/")[1]
    return next((unit for unit, folders in UNITS.items() if folder in folders), None)


def collect(points):
    """Sum every RTL point over instances and builds, and every checker cover property."""
    rtl = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in points:
        path = repo_path(fields.get("f", ""))
        if path is None:
            continue
        kind = fields.get("t")
        line = int(fields.get("l", 0))
        if path.startswith("rtl/") and kind in ("line", "branch"):
            key = (path, line, fields.get("n", ""), kind, fields.get("o", ""), fields.get("S", str(line)))
            rtl[key] += count
        elif path.startswith("dv/checkers/") and kind == "user":
            covers[(path, line, fields.get("o", ""))] += count
    return rtl, covers


def lines_of(span):
    for part in span.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def unit_figures(rtl):
    """Count source lines and branch points of every unit, with the holes of each."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    for (path, line, column, kind, name, span), count in rtl.items():
        unit = unit_of(path)
        if unit is None:
            sys.exit(f"coverage: {path} belongs to no unit, add its folder to UNITS")
        for number in lines_of(span):
            if excluded(path, number) is None:
                key = (path, number)
                lines[unit][key] = lines[unit].get(key, 0) + count
        if kind == "branch" and excluded(path, line) is None:
            key = (path, line, column, name)
            branches[unit][key] = branches[unit].get(key, 0) + count
    return lines, branches


def percent(hits, total):
    return 100.0 * hits / total if total else 0.0


def ranges(missed, lines):
    """Group missed lines into runs that no counted line interrupts."""
    runs = []
    for path, number in missed:
        last = runs[-1] if runs else None
        if last and last[0] == path and all(lines.get((path, between), 0) == 0
                                            for between in range(last[2] + 1, number)):
            last[2] = number
        else:
            runs.append([path, number, number])
    return runs


def report_unit(output, unit, lines, branches):
    missed_lines = sorted(key for key, count in lines.items() if not count)
    missed_branches = sorted(key for key, count in branches.items() if not count)
    with open(output / f"{unit}.txt", "w") as report:
        report.write(f"{unit}: {len(lines) - len(missed_lines)} of {len(lines)} lines, "
                     f"{len(branches) - len(missed_branches)} of {len(branches)} branches\n\n")
        report.write("lines never run\n")
        for path, first, last in ranges(missed_lines, lines):
            span = f"{first}" if first == last else f"{first}-{last}"
            report.write(f"  {path}:{span}  {source_line(path, first)}\n")
        report.write("\nbranches never taken\n")
        for path, number, _, name in missed_branches:
            report.write(f"  {path}:{number}  {name:9}  {source_line(path, number)}\n")
    return len(lines) - len(missed_lines), len(lines), len(branches) - len(missed_branches), len(branches)


SECTION_RULE = re.compile(r"^([=\-~^\"'`#*+])\1*$")
TABLE_RULE = re.compile(r"^=+( +=+)+$")
LITERAL = re.compile(r"^``(?P<name>[^`]+)``$")


def table_error(line, message):
    sys.exit(f"coverage: {PLAN.relative_to(REPO)}:{line}: {message}")


def plan_table(lines, heading, header):
    """Rows of the simple table that opens the section under heading, each as its cells with continuation lines."""
    starts = [index for index, text in enumerate(lines[:-1])
              if text == heading and SECTION_RULE.match(lines[index + 1]) and len(lines[index + 1]) >= len(heading)]
    if len(starts) != 1:
        table_error(0, f"expected one section {heading!r}, found {len(starts)}")

    # Take the first table of the section, and fail on a later heading before it
    index = starts[0] + 2
    while index < len(lines) and not TABLE_RULE.match(lines[index]):
        if index + 1 < len(lines) and lines[index] and SECTION_RULE.match(lines[index + 1]):
            break
        index += 1
    if index == len(lines) or not TABLE_RULE.match(lines[index]):
        table_error(starts[0] + 1, f"section {heading!r} has no table")
    rule = lines[index]
    columns = [match.start() for match in re.finditer(r"=+", rule)]

    def cells(number):
        text = lines[number]
        for start in columns[1:]:
            if len(text) > start and text[start - 1] != " ":
                table_error(number + 1, "text crosses a column boundary")
        bounds = [*columns, None]
        return [text[begin:end].strip() if end else text[begin:].strip() for begin, end in zip(bounds, bounds[1:])]

    # Check the header, then read rows until the closing rule
    if index + 2 >= len(lines) or cells(index + 1) != header or lines[index + 2] != rule:
        table_error(index + 2, f"table of {heading!r} must have the header {' | '.join(header)}")
    rows = []
    number = index + 3
    while number < len(lines) and lines[number] != rule:
        if not lines[number].strip():
            table_error(number + 1, f"blank line inside the table of {heading!r}")
        row = cells(number)
        if row[0]:
            rows.append((number + 1, row))
        elif not rows:
            table_error(number + 1, "continuation line before the first row")
        else:
            for column, cell in enumerate(row):
                rows[-1][1][column] = f"{rows[-1][1][column]} {cell}".strip()
        number += 1
    if number == len(lines):
        table_error(number, f"table of {heading!r} has no closing rule")
    if not rows:
        table_error(number + 1, f"table of {heading!r} has no rows")
    return rows


def literal_name(line, cell):
    match = LITERAL.match(cell)
    if not match or not re.fullmatch(r"[\w.]+", match["name"]):
        table_error(line, f"expected one name in double backquotes, found {cell!r}")
    return match["name"]


def read_plan():
    """Read the cover groups with their bin counts, and the checker covers that never fire with their reasons."""
    if not PLAN.exists():
        sys.exit(f"coverage: {PLAN.relative_to(REPO)} is missing")
    lines = PLAN.read_text().splitlines()
    groups = {}
    for line, (name, bins, _) in plan_table(lines, GROUP_SECTION, GROUP_HEADER):
        name = literal_name(line, name)
        if not bins.isdigit() or name in groups:
            table_error(line, f"group {name} needs one row with its bin count")
        groups[name] = int(bins)
    unreached = {}
    for line, (name, reason) in plan_table(lines, UNREACHED_SECTION, UNREACHED_HEADER):
        name = literal_name(line, name)
        if not name.startswith("c_") or not reason or name in unreached:
            table_error(line, f"cover {name} needs one row with its reason")
        unreached[name] = reason
    return groups, unreached


def check_covers(covers, unreached):
    """Print the checker covers never reached and return the failures against the list of those that never fire."""
    fired = defaultdict(int)
    places = defaultdict(list)
    for (path, line, name), count in covers.items():
        fired[name] += count
        places[name].append(f"{path}:{line}")
    never = sorted(name for name, count in fired.items() if not count)
    print(f"coverage: {len(fired) - len(never)} of {len(fired)} checker cover properties reached")
    for name in never:
        print(f"  never reached: {name} ({', '.join(places[name])})" + ("" if name in unreached else "  not listed"))
    unlisted = [name for name in never if name not in unreached]
    reached = sorted(name for name in unreached if fired.get(name))
    absent = sorted(name for name in unreached if name not in fired)
    for name in reached:
        print(f"  listed as never firing but reached: {name}")
    for name in absent:
        print(f"  listed as never firing but not in the data: {name}")

    failures = []
    if not covers:
        failures.append("checker covers")
    if unlisted:
        failures.append(f"{len(unlisted)} checker covers never reached and not listed")
    if reached or absent:
        failures.append(f"{len(reached) + len(absent)} covers of the list in {PLAN.name} reached or missing")
    return failures


def check_groups(bins, groups):
    """Print every cover group with its missed bins and return the failures against the test plan."""
    print(f"coverage: testbench cover points of {len(bins)} groups, {len(groups)} in the test plan")
    missed_bins = 0
    for name, hits in sorted(bins.items()):
        missed = [key for key, count in hits.items() if not count]
        missed_bins += len(missed)
        planned = groups.get(name)
        note = "" if planned == len(hits) else ("  not in the test plan" if planned is None
                                                 else f"  the test plan gives {planned} bins")
        print(f"  {name:32} {len(hits) - len(missed):3} of {len(hits):3} bins"
              + (f", missing {', '.join(missed)}" if missed else "") + note)
    unplanned = [name for name in bins if groups.get(name) != len(bins[name])]
    unsampled = sorted(name for name in groups if name not in bins)
    for name in unsampled:
        print(f"  {name:32} never sampled")

    failures = []
    if not bins:
        failures.append("cover points")
    if missed_bins:
        failures.append(f"{missed_bins} cover point bins missed")
    if unplanned or unsampled:
        failures.append(f"{len(unplanned) + len(unsampled)} cover groups differ from the test plan")
    return failures


def cover_points(files):
    """Merge the testbench cover points that runs write to coverage.json beside their coverage data."""
    merged = {}
    for path in (data.parent / "coverage.json" for data in files):
        if not path.exists():
            continue
        for name, bins in json.loads(path.read_text()).items():
            total = merged.setdefault(name, {})
            for key, hits in bins.items():
                total[key] = total.get(key, 0) + hits
    return merged


def main():
    parser = argparse.ArgumentParser(description="Merge and report the coverage of make test.")
    parser.add_argument("sim", type=Path, help="simulation build folder of make test")
    parser.add_argument("output", type=Path, help="report folder")
    args = parser.parse_args()

    # Read the test plan's groups and the covers listed as never firing
    groups, unreached = read_plan()
    print(f"coverage: {len(groups)} cover groups and {len(unreached)} covers that never fire read from "
          f"{PLAN.relative_to(REPO)}")

    # Merge the runs
    files = find_data(args.sim)
    rtl, covers = collect(parse(merge(files, args.output)))
    if not rtl:
        sys.exit("coverage: the data holds no RTL line or branch points")
    lines, branches = unit_figures(rtl)

    # Report every unit against the target
    failed = []
    print(f"coverage: RTL lines and branches per unit, target {TARGET:.0f}% of each, holes in {args.output}/<unit>.txt")
    print(f"  {'unit':8} {'lines':>17} {'branches':>17}")
    totals = [0, 0, 0, 0]
    for unit in UNITS:
        figures = report_unit(args.output, unit, lines[unit], branches[unit])
        totals = [total + figure for total, figure in zip(totals, figures)]
        if unit in STRUCTURAL and figures == (0, 0, 0, 0):
            print(f"  {unit:8} no line or branch points, only instances and assigns")
            continue
        line_percent, branch_percent = percent(*figures[:2]), percent(*figures[2:])
        below = line_percent < TARGET or branch_percent < TARGET
        if below:
            failed.append(unit)
        print(f"  {unit:8} {figures[0]:5}/{figures[1]:5} {line_percent:5.1f}% "
              f"{figures[2]:5}/{figures[3]:5} {branch_percent:5.1f}%{'  below target' if below else ''}")
    print(f"  {'all':8} {totals[0]:5}/{totals[1]:5} {percent(*totals[:2]):5.1f}% "
          f"{totals[2]:5}/{totals[3]:5} {percent(*totals[2:]):5.1f}%")

    # List the exclusions and the lines they removed
    for name, rule, reason in EXCLUSIONS:
        hits = sorted({(path, number) for (path, number, *_) in rtl if excluded(path, number) == name})
        print(f"coverage: excluded {name}")
        print(f"  {reason}")
        for path, first, last in ranges(hits, {}):
            print(f"  {path}:{first}-{last}")

    # Report the checker cover properties and the testbench cover points
    failed += check_covers(covers, unreached)
    failed += check_groups(cover_points(files), groups)

    if failed:
        sys.exit(f"coverage: below target or missing: {'; '.join(failed)}")
    print("coverage: every unit at or above target, every planned bin hit and every unlisted cover reached")


if __name__ == "__main__":
    main()
