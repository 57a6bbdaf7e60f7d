#!/usr/bin/env python3
# Mutation runs

import argparse
import csv
import filecmp
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().with_name("mutants.tsv")
MAX_WAIVED = 2
BUILDS = ("small", "large")
PASSED = re.compile(r"\b(\d+) passed")
FAILED = re.compile(r"\b(\d+) failed")
REASONS = (re.compile(r"Assertion failed in \S*?(a_\w+)"), re.compile(r"(AssertionError: .*)"),
           re.compile(r"(SimTimeoutError)"), re.compile(r"^E\s+(\w*Error: .*)", re.MULTILINE))

# A simulator that dies leaves no results file, which is no kill even though pytest fails
CRASHES = re.compile(r"Simulation terminated abnormally|return code: -\d+|Segmentation fault|core dumped|"
                     r"Fatal Python error")
# Builds go through ccache unless it is missing or switched off, as in test_runner
CACHED = os.environ.get("ODR_CCACHE", "1") != "0" and shutil.which("ccache") is not None
PRINT_LOCK = threading.Lock()
RUNNING = set()
STOPPING = threading.Event()


def say(text):
    with PRINT_LOCK:
        print(text, flush=True)


def load(table):
    lines = [line for line in table.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def invalid(row):
    if None in row.values() or None in row:
        return "wrong number of fields"
    if not row["line"].isdigit():
        return f"line {row['line']!r} is not a number"
    if row["old"] == row["new"]:
        return "old and new text are the same"
    if row["build"] not in BUILDS:
        return f"unknown build {row['build']!r}"
    if not row["test"]:
        return "no test named"
    return None


def locate(row, root):
    # Find the old text on its line, or else the one other line it moved to
    path = root / row["file"]
    if not path.is_file():
        return None, f"{row['file']} no longer exists"
    lines = path.read_text().splitlines()
    line = int(row["line"])
    if 1 <= line <= len(lines) and lines[line - 1].strip() == row["old"]:
        return line, None
    found = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(found) == 1:
        return found[0], f"moved from line {line} to line {found[0]}"
    if found:
        return None, f"line {line} no longer holds the old text, which is on lines {found}"
    return None, f"line {line} no longer exists, the old text is not in {row['file']}"


def apply(row, line, root):
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    text = lines[line - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[line - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # Read the copy back, so that a fault that did not land is never run
    if path.read_text().splitlines()[line - 1].strip() != row["new"]:
        raise RuntimeError(f"{row['file']}:{line} does not hold the new text after the edit")


def step(command, env, log, timeout, usage):
    # Run in its own process group, so that a time-out also stops the simulator below pytest
    if timeout <= 0 or STOPPING.is_set():
        return None
    deadline = time.time() + timeout
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=REPO, env=env, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        RUNNING.add(process)
        try:
            # Reap through wait4, which also gives the processor time of the step and of everything below it
            while True:
                pid, status, resources = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    usage.append(resources.ru_utime + resources.ru_stime)
                    process.returncode = os.waitstatus_to_exitcode(status)
                    return process.returncode
                if time.time() > deadline:
                    stop(process)
                    return None
                time.sleep(0.2)
        except ChildProcessError:
            # Reaped by stop() after an interrupt
            return None
        except KeyboardInterrupt:
            stop(process)
            raise
        finally:
            RUNNING.discard(process)


def stop(process):
    for sig in (signal.SIGTERM, signal.SIGKILL):
        try:
            os.killpg(process.pid, sig)
        except ProcessLookupError:
            return
        try:
            process.wait(timeout=10)
            return
        except subprocess.TimeoutExpired:
            continue


def copy(folder):
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(REPO / "rtl", folder / "rtl")


def same(left, right):
    compare = filecmp.dircmp(left, right)
    if compare.left_only or compare.right_only or compare.diff_files or compare.funny_files:
        return False
    return all(same(left / name, right / name) for name in compare.subdirs)


def prepare(row, line, folder):
    # Keep a copy that already holds exactly this fault, so that its kept build is reused
    staged = folder.with_name(folder.name + ".new")
    copy(staged)
    apply(row, line, staged)
    if (folder / "rtl").is_dir() and same(staged / "rtl", folder / "rtl"):
        shutil.rmtree(staged)
    else:
        shutil.rmtree(folder, ignore_errors=True)
        staged.rename(folder)


def reason(log):
    text = log.read_text(errors="replace")
    for pattern in REASONS:
        match = pattern.search(text)
        if match:
            return match.group(1)[:160]
    return "test failed"


def build_command(build):
    return [sys.executable, "-c", f"import test_runner; test_runner.build({build!r})"]


def run_tests(row, folder, env, started, timeout, clean, usage):
    # Name the logs by row on the shared unmutated copy, where rows run side by side
    suffix = f"-{row['id']}" if clean else ""
    build_log = folder / f"build{suffix}.log"

    # Build first, so that a copy that does not compile is told apart from a failing test
    code = step(build_command(row["build"]), env, build_log, timeout - (time.time() - started), usage)
    if code is None:
        return "timeout", f"build stopped at the {timeout} s limit"
    if code != 0:
        return "error", f"build failed, see {build_log}"

    # Keep to the cases of the row's build, whose names end in _large on the large build
    build_only = "_large" if row["build"] == "large" else "not _large"
    test = [sys.executable, "-m", "pytest", "dv/tests", "-p", "no:cacheprovider", "--runxfail", "-rA",
            "-k", f"({row['test']}) and {build_only}"]
    log = folder / f"test{suffix}.log"
    code = step(test, env, log, timeout - (time.time() - started), usage)
    text = log.read_text(errors="replace")
    passed = PASSED.search(text)
    failed = FAILED.search(text)
    if code is None:
        return "timeout", f"test stopped at the {timeout} s limit"
    if code == 1 and failed:
        if CRASHES.search(text) and not REASONS[0].search(text):
            return "error", f"simulator crashed, see {log}"
        return "fail", reason(log)
    if code == 0 and passed and not failed:
        return "pass", f"{passed.group(1)} passed"
    return "error", f"pytest exit code {code} with {passed.group(0) if passed else 'none passed'}, see {log}"


def judge(row, outcome, clean):
    # Turn a test outcome into the row's result, where a time-out or a crash is never a kill
    if clean:
        return {"pass": "passed", "fail": "failed"}.get(outcome, "error")
    if outcome == "fail":
        return "killed"
    if outcome == "pass":
        return "waived" if row["waiver"] else "survived"
    return "error"


def run_row(row, root, timeout, clean, keep, build_jobs):
    started = time.time()
    problem = invalid(row)
    line, note = (None, problem) if problem else locate(row, REPO)
    if line is None:
        return "error", note, None, row["file"]

    where = f"{row['file']}:{line}"
    say(f"{row['id']}  started   {row['kind']:7}  {where}  [{row['test']}]" + (f"  ({note})" if note else ""))
    folder = root / ("clean" if clean else row["id"])
    try:
        if not clean:
            prepare(row, line, folder)
    except (OSError, RuntimeError) as failure:
        return "error", f"cannot apply: {failure}", note, where
    usage = []
    outcome, detail = run_tests(row, folder, environment(folder, build_jobs), started, timeout, clean, usage)
    result = judge(row, outcome, clean)
    if not clean and not keep:
        shutil.rmtree(folder / "sim", ignore_errors=True)
    times = "+".join(f"{seconds:.0f}" for seconds in usage)
    return result, f"{time.time() - started:.0f} s, {times} s of processor time, {detail}", note, where


def environment(folder, build_jobs):
    env = dict(os.environ, ODR_FILELIST=str(folder / "rtl" / "odr.f"), ODR_BUILD_DIR=str(folder / "sim"),
               PYTHONPATH=str(REPO / "dv" / "tests"))
    env.setdefault("ODR_BUILD_JOBS", str(build_jobs))

    # Build the copies without coverage counts, which no row needs and which slow every build
    env.setdefault("ODR_COVERAGE", "0")
    return env


def warm(builds, root, timeout, build_jobs):
    """Build the unmutated design, so that every row finds the objects it did not change in the compiler cache."""
    folder = root / "clean"
    for build in builds:
        say(f"mutants: building the unmutated {build} design to fill the compiler cache")
        started = time.time()
        usage = []
        log = folder / f"build-{build}.log"
        code = step(build_command(build), environment(folder, build_jobs), log, timeout, usage)
        if code is None:
            sys.exit(f"mutants: the build of the unmutated {build} design was stopped, see {log}")
        if code != 0:
            sys.exit(f"mutants: the unmutated {build} design does not build, see {log}")
        say(f"mutants: built the unmutated {build} design in {time.time() - started:.0f} s, "
            f"{usage[0]:.0f} s of processor time")


def interrupt(signum, frame):
    raise KeyboardInterrupt


def main():
    # Stop on SIGTERM as on Ctrl-C, because a run started in the background ignores SIGINT
    signal.signal(signal.SIGTERM, interrupt)
    signal.signal(signal.SIGINT, interrupt)
    cores = len(os.sched_getaffinity(0))
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=REPO / "build" / "mutants", help="build folder")
    parser.add_argument("--jobs", type=int, default=cores, help=f"rows run at once, {cores} by default")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one row, seconds")
    parser.add_argument("--only", nargs="*", help="ids of the rows to run")
    parser.add_argument("--clean", action="store_true", help="run each test on the unmutated design instead")
    parser.add_argument("--keep", action="store_true", help="keep the simulator builds")
    args = parser.parse_args()
    if args.jobs < 1:
        sys.exit("mutants: --jobs must be at least 1")

    # Check the table before running anything
    rows = load(TABLE)
    waived = [row for row in rows if row.get("waiver")]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} may be")
    ids = [row.get("id") for row in rows]
    if len(set(ids)) != len(ids):
        sys.exit("mutants: the table repeats a row id")
    if args.only:
        unknown = sorted(set(args.only) - set(ids))
        if unknown:
            sys.exit(f"mutants: no rows named {' '.join(unknown)}")
        rows = [row for row in rows if row["id"] in args.only]

    # Share the cores between the rows that build at once
    build_jobs = max(1, cores // args.jobs)
    root = args.build.resolve()
    root.mkdir(parents=True, exist_ok=True)
    started = time.time()
    say(f"mutants: {len(rows)} rows, {args.jobs} at a time, in {root}")

    # Build the unmutated design alone first, rather than every row at once from an empty cache
    if args.clean or CACHED:
        copy(root / "clean")
        warm(sorted({row["build"] for row in rows if row.get("build") in BUILDS}), root, args.timeout, cores)

    # Run the rows, printing each as it finishes
    results = {}
    by_id = {row["id"]: row for row in rows}
    pool = ThreadPoolExecutor(args.jobs)
    try:
        futures = {pool.submit(run_row, row, root, args.timeout, args.clean, args.keep, build_jobs): row["id"]
                   for row in rows}
        for future in as_completed(futures):
            row = by_id[futures[future]]
            try:
                results[row["id"]] = future.result()
            except Exception as failure:  # pylint: disable=broad-except
                results[row["id"]] = ("error", f"runner failed: {failure!r}", None, row["file"])
            result, detail, _, where = results[row["id"]]
            say(f"{row['id']}  {result:8}  {row['kind']:7}  {where}  {detail}  [{len(results)} of {len(rows)} done]")
    except KeyboardInterrupt:
        # Stop the running builds and tests, since the workers would otherwise finish their rows
        STOPPING.set()
        pool.shutdown(wait=False, cancel_futures=True)
        for process in list(RUNNING):
            stop(process)
        raise
    pool.shutdown()
    if CACHED and not args.clean and not args.keep:
        shutil.rmtree(root / "clean" / "sim", ignore_errors=True)

    # Summarize and judge
    names = ("passed", "failed", "error") if args.clean else ("killed", "survived", "waived", "error")
    outcomes = [results[row["id"]][0] for row in rows]
    counts = ", ".join(f"{outcomes.count(name)} {name}" for name in names)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    say(f"mutants: {counts}, timeouts counted as errors, in {time.time() - started:.0f} s of wall time "
        f"and {usage.ru_utime + usage.ru_stime:.0f} s of processor time")
    for row in rows:
        result, detail, note, _ = results[row["id"]]
        if note and result != "error":
            say(f"mutants: {row['id']} old text {note}, so its line number in the table is stale")
        if result == "killed" and row["waiver"]:
            say(f"mutants: {row['id']} is waived but was killed, so its waiver is no longer needed")
        elif result not in ("killed", "passed"):
            say(f"mutants: {row['id']} {result}: {row['waiver'] if result == 'waived' else detail}")
    good = ("passed",) if args.clean else ("killed", "waived")
    bad = [row["id"] for row, result in zip(rows, outcomes) if result not in good]
    if bad:
        what = "tests that do not pass on the unmutated design" if args.clean else "rows not killed"
        sys.exit(f"mutants: {what}: {' '.join(bad)}")


if __name__ == "__main__":
    main()
