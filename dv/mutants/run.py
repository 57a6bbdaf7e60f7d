#!/usr/bin/env python3
# Mutation runs

import argparse
import csv
import filecmp
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().with_name("mutants.tsv")
MAX_WAIVED = 2
PASSED = re.compile(r"(\d+) passed")
REASONS = (re.compile(r"Assertion failed in \S*?(a_\w+)"), re.compile(r"(AssertionError: .*)"),
           re.compile(r"(SimTimeoutError)"), re.compile(r"^E\s+(\w*Error: .*)", re.MULTILINE))
PRINT_LOCK = threading.Lock()


def say(text):
    with PRINT_LOCK:
        print(text, flush=True)


def load(table):
    lines = [line for line in table.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def apply(row, rtl):
    # Match the old text exactly, taking the occurrence nearest the line hint
    path = rtl.parent / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    hint = int(row["line"]) - 1
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        raise RuntimeError(f"{row['id']}: old text not found in {row['file']}: {row['old']}")
    index = min(found, key=lambda candidate: abs(candidate - hint))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def step(command, env, log, timeout):
    with open(log, "w") as out:
        try:
            return subprocess.run(command, cwd=REPO, env=env, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def copy(folder):
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(REPO / "rtl", folder / "rtl")


def same(left, right):
    compare = filecmp.dircmp(left, right)
    if compare.left_only or compare.right_only or compare.diff_files or compare.funny_files:
        return False
    return all(same(left / name, right / name) for name in compare.subdirs)


def prepare(row, folder):
    # Keep a copy that already holds exactly this fault, so that its kept build is reused
    staged = folder.with_name(folder.name + ".new")
    copy(staged)
    line = apply(row, staged / "rtl")
    if (folder / "rtl").is_dir() and same(staged / "rtl", folder / "rtl"):
        shutil.rmtree(staged)
    else:
        shutil.rmtree(folder, ignore_errors=True)
        staged.rename(folder)
    return line


def reason(log):
    text = log.read_text(errors="replace")
    for pattern in REASONS:
        match = pattern.search(text)
        if match:
            return match.group(1)[:160]
    return "test failed"


def run_row(row, root, timeout, mutate, keep):
    started = time.time()
    folder = root / (row["id"] if mutate else "clean")
    line = row["line"]
    if mutate:
        line = prepare(row, folder)
    env = dict(os.environ, ODR_FILELIST=str(folder / "rtl" / "odr.f"), ODR_BUILD_DIR=str(folder / "sim"))
    env.setdefault("ODR_BUILD_JOBS", "2")

    # Build first, so that a copy that does not compile is told apart from a failing test
    build = [sys.executable, "-c", f"import test_runner; test_runner.build({row['build']!r})"]
    env["PYTHONPATH"] = str(REPO / "dv" / "tests")
    code = step(build, env, folder / "build.log", timeout)
    if code != 0:
        result = "timeout" if code is None else "error"
    else:
        # Keep to the cases of the row's build, whose names end in _large on the large build
        build_only = "_large" if row["build"] == "large" else "not _large"
        test = [sys.executable, "-m", "pytest", "dv/tests", "-p", "no:cacheprovider", "--runxfail", "-rA",
                "-k", f"({row['test']}) and {build_only}"]
        code = step(test, env, folder / "test.log", timeout - (time.time() - started))
        passed = PASSED.search((folder / "test.log").read_text())
        if code is None:
            result = "timeout"
        elif code == 1:
            result = "killed"
        elif code == 0 and passed:
            result = "survived"
        else:
            result = "error"
    if mutate and not keep:
        shutil.rmtree(folder / "sim", ignore_errors=True)
    wall = time.time() - started
    say(f"{row['id']}  {result:8}  {row['kind']:7}  {row['file']}:{line}  [{row['test']}]  {wall:.0f} s")
    if result == "killed":
        say(f"     {reason(folder / 'test.log')}")
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=REPO / "build" / "mutants", help="build folder")
    parser.add_argument("--jobs", type=int, default=2, help="mutants run at once")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one mutant, seconds")
    parser.add_argument("--only", nargs="*", help="ids of the rows to run")
    parser.add_argument("--clean", action="store_true", help="run each test on the unmutated design instead")
    parser.add_argument("--keep", action="store_true", help="keep the simulator builds")
    args = parser.parse_args()

    # Check the table before running anything
    rows = load(TABLE)
    waived = [row for row in rows if row["waiver"]]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} may be")
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    for row in rows:
        if row["old"] == row["new"] or row["build"] not in ("small", "large"):
            sys.exit(f"mutants: {row['id']} is not a valid row")
        if row["old"] not in (line.strip() for line in (REPO / row["file"]).read_text().splitlines()):
            sys.exit(f"mutants: {row['id']}: old text not found in {row['file']}: {row['old']}")

    # Run the rows, a few at a time
    started = time.time()
    say(f"mutants: {len(rows)} rows, {args.jobs} at a time, in {args.build}")
    args.build.mkdir(parents=True, exist_ok=True)
    if args.clean:
        copy(args.build.resolve() / "clean")
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, args.build.resolve(), args.timeout, not args.clean,
                                                    args.keep), rows))

    # Summarize and judge
    counts = {name: results.count(name) for name in ("killed", "survived", "error", "timeout")}
    say(f"mutants: {', '.join(f'{count} {name}' for name, count in counts.items())} "
        f"in {time.time() - started:.0f} s")
    if args.clean:
        bad = [row["id"] for row, result in zip(rows, results) if result != "survived"]
        if bad:
            sys.exit(f"mutants: tests that fail on the unmutated design: {' '.join(bad)}")
        return
    bad = [row["id"] for row, result in zip(rows, results)
           if result != "killed" and not (result == "survived" and row["waiver"])]
    for row in waived:
        say(f"mutants: {row['id']} waived: {row['waiver']}")
    if bad:
        sys.exit(f"mutants: not killed: {' '.join(bad)}")


if __name__ == "__main__":
    main()
