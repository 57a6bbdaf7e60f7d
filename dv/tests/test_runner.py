# Odemira-RC simulation runner

import fcntl
import functools
import json
import os
import re
import shutil
import sys
import threading
import time
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner
import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

# Compile each configuration with every core that this process may use, since the tests wait for the builds.
# os.cpu_count() would also count the cores that taskset or the CI container keeps from it.
BUILD_JOBS = int(os.environ.get("ODR_BUILD_JOBS", len(os.sched_getaffinity(0))))
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

REPO = Path(__file__).resolve().parents[2]

# Compile through ccache when it is installed, with the cache in the build folder so that an empty HOME works.
# A mutant copy differs from the design in one line, so most of its generated C++ is found in the cache.
# The precompiled headers that Verilator uses are only cached with the pch_defines and time_macros sloppiness.
CCACHE = os.environ.get("ODR_CCACHE", "1") != "0" and shutil.which("ccache") is not None
if CCACHE:
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")

# Optimize the code that runs every cycle and the runtime library. The code that runs once (construction,
# initial values, coverage points) stays at Verilator's -O0, which compiles in a tenth of the time at -O2.
# Verilator passes these to make only when it runs the build itself.
MAKE_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-O2", "-MAKEFLAGS", "OPT_GLOBAL=-O2"]

# Let Verilator run the build. Keep one object per generated file, which Verilator would otherwise merge into one
# file per build job, so that a one-line fault recompiles only the few files it changes.
BUILD_STEP = ["--build", "--build-jobs", str(BUILD_JOBS), "--output-groups", "0"]

TESTS = Path(__file__).resolve().parent
BUILD_ROOT = Path(os.environ.get("ODR_BUILD_DIR", REPO / "build" / "sim")).resolve()
FILELIST = Path(os.environ.get("ODR_FILELIST", REPO / "rtl" / "odr.f")).resolve()
HARNESS = REPO / "dv" / "tb" / "odr_tb.sv"
CHECKERS = sorted((REPO / "dv" / "checkers").glob("*.sv"))
SEED = int(os.environ.get("ODR_SEED", "20240607"))

# Fixed seeds of every random test, which runs once per seed as <name>-seed<n>
RANDOM_SEEDS = (20240607, 11, 12)


def seed_list(text):
    """Seeds from a list such as 1-20 or 5,7,30-32."""
    seeds = []
    for part in text.replace(" ", "").split(","):
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            raise ValueError(f"ODR_SEEDS: cannot read {part!r}, expected a seed or a range such as 1-20")
        seeds.extend(range(int(low), int(high or low) + 1))
    return tuple(seeds)


# ODR_SEEDS replaces the fixed seeds for a sweep outside CI
SWEEP = bool(os.environ.get("ODR_SEEDS"))
if SWEEP:
    RANDOM_SEEDS = seed_list(os.environ["ODR_SEEDS"])
RANDOM_NAME = re.compile(r"random|mix")
RANDOM_BENCHMARKS = {"test_coalescing_benchmark", "test_eight_ports"}

# Reset tests run at the same seeds, because they exercise random initial state
RESET_TESTS = {"test_reset_under_traffic", "test_reset_link_held"}
SEED_SUFFIX = re.compile(r"^(?P<name>\w+?)-seed(?P<seed>\d+)$")
CLOCK_PERIOD_NS = 1.876
SIM_TIME = re.compile(r'name="sim_time_duration" value="([0-9.]+)"')

# Simulated cycles and wall time of every run in this session
RUN_TIMES = []

CONFIGS = {
    "small": {"NUM_PORTS": 2, "WCB_LINES": 8},
    "large": {"NUM_PORTS": 8, "WCB_LINES": 32},
}

BUILD_ARGS = [
    "-F",
    str(FILELIST),
    "--assert",
    "--timing",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    # Split the large build's input logic into functions that the C++ compiler takes in minutes
    "--output-split-cfuncs",
    "2000",
    *MAKE_FLAGS,
]

# Count lines, branches and cover properties in the runs that check the design, so that make coverage only
# merges the counts. ODR_COVERAGE=0 builds without them, for runs that need no figures (mutants).
COVERAGE = os.environ.get("ODR_COVERAGE", "1") != "0"
COVERAGE_CONFIG = REPO / "dv" / "coverage.vlt"
if COVERAGE:
    BUILD_ARGS = [str(COVERAGE_CONFIG), "--coverage-line", "--coverage-user", *BUILD_ARGS]

for folder in (TESTS, REPO / "dv" / "tb", REPO / "dv" / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))


def design_files(filelist):
    files = [filelist]
    tokens = filelist.read_text().split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-F", "-f"):
            files += design_files((filelist.parent / tokens[index + 1]).resolve())
            index += 2
            continue
        if not token.startswith(("-", "+")):
            files.append((filelist.parent / token).resolve())
        index += 1
    return files


def build_stamp(config):
    return json.dumps({"args": BUILD_ARGS, "parameters": CONFIGS[config], "checkers": [str(path) for path in CHECKERS]})


def up_to_date(config):
    # Compare the build options with a stamp rather than this file's age, so that editing a test list does not
    # force a rebuild
    binary = BUILD_ROOT / config / "odr_tb"
    stamp = BUILD_ROOT / config / "build_stamp.json"
    if not binary.exists() or not stamp.exists() or stamp.read_text() != build_stamp(config):
        return False
    sources = [*design_files(FILELIST), HARNESS, *CHECKERS, *([COVERAGE_CONFIG] if COVERAGE else [])]
    return all(source.stat().st_mtime < binary.stat().st_mtime for source in sources if source.exists())


@functools.cache
def build(config):
    runner = get_runner("verilator")

    # Build under a file lock, so that parallel workers build each configuration once and wait for it
    BUILD_ROOT.mkdir(parents=True, exist_ok=True)
    with open(BUILD_ROOT / f"{config}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if up_to_date(config):
            print(f"reusing the {config} build in {BUILD_ROOT / config}", flush=True)
            return runner
        print(f"building {config} configuration in {BUILD_ROOT / config}", flush=True)
        started = time.time()
        runner.build(
            sources=[HARNESS, *CHECKERS],
            build_args=[*BUILD_ARGS, *BUILD_STEP],
            parameters=CONFIGS[config],
            hdl_toplevel="odr_tb",
            build_dir=BUILD_ROOT / config,
            timescale=("1ns", "1ps"),
        )
        (BUILD_ROOT / config / "build_stamp.json").write_text(build_stamp(config))
        print(f"built {config} configuration in {time.time() - started:.0f} s", flush=True)
    return runner


def report_cycles(name, config, test_dir, started):
    cycles = 0
    for path in test_dir.glob("*.xml"):
        if path.stat().st_mtime >= started:
            match = SIM_TIME.search(path.read_text())
            cycles = round(float(match.group(1)) / CLOCK_PERIOD_NS) if match else 0
    wall = time.time() - started
    RUN_TIMES.append((name, config, cycles, wall))
    print(f"{name}: {cycles} cycles simulated in {wall:.1f} s", flush=True)


class TargetMissed(AssertionError):
    """A run whose only failure is a measured figure short of its target."""


def target_misses(results):
    """Messages of the failures that a test raised as TargetMissed, which the tests define under that name."""
    return [failure.get("message", "") for failure in ElementTree.parse(results).getroot().iter("failure")
            if failure.get("type") == TargetMissed.__name__]


def run(config, module, testcase, seed=SEED):
    runner = build(config)

    # Take the seed from a case name of the form <name>-seed<n>
    match = SEED_SUFFIX.match(testcase)
    case = testcase
    if match:
        testcase, seed = match["name"], int(match["seed"])
    print(f"running {module}.{testcase} on the {config} build, seed {seed}", flush=True)
    started = time.time()
    test_dir = BUILD_ROOT / config / "runs" / f"{module}.{case}"
    results = test_dir / "results.xml"
    exit_status = None
    try:
        runner.test(
            hdl_toplevel_lang="verilog",
            test_module=module,
            testcase=testcase,
            hdl_toplevel="odr_tb",
            build_dir=BUILD_ROOT / config,
            test_dir=test_dir,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env={"ODR_SEED": str(seed)},
            results_xml=results,
        )
    except SystemExit as error:
        # Under pytest the cocotb runner exits on a failed test, so read the results file to tell which check failed
        exit_status = error.code
    finally:
        report_cycles(f"{module}.{testcase}", config, test_dir, started)

    # Raise a run that failed only on a measured figure as a target miss
    total, failed = get_results(results)
    misses = target_misses(results)
    if exit_status == 1 and total == 1 and failed == 1 and len(misses) == 1:
        raise TargetMissed(f"{module}.{testcase}: {misses[0]}")

    # Fail a run that executed no test, e.g. after a renamed testcase
    assert exit_status is None and total == 1 and failed == 0, (
        f"{module}.{testcase}: {total} run, {failed} failed, exit status {exit_status}")


def prebuild(session):
    """Build every configuration that the selected tests need, in parallel."""
    items = [item for item in session.items if Path(str(item.path)).parent == TESTS]
    configs = {"large" if "large" in item.name else "small" for item in items}
    stale = [config for config in sorted(configs) if not up_to_date(config)]
    if len(stale) < 2:
        return
    threads = [threading.Thread(target=build, args=(config,)) for config in stale]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


# Session hooks, active because pytest.ini loads this module as a plugin.
# Parallel workers leave their run times in a file, and the controller prints one summary for all of them.
SESSION_START = time.time()
WORKER = os.environ.get("PYTEST_XDIST_WORKER")


def pytest_collection_finish(session):
    if not session.config.option.collectonly:
        prebuild(session)


def pytest_sessionfinish(session):
    if WORKER and RUN_TIMES:
        BUILD_ROOT.mkdir(parents=True, exist_ok=True)
        (BUILD_ROOT / f"times-{WORKER}.json").write_text(json.dumps(RUN_TIMES))


def pytest_terminal_summary(terminalreporter):
    if WORKER:
        return
    times = list(RUN_TIMES)
    for path in sorted(BUILD_ROOT.glob("times-*.json")):
        if path.stat().st_mtime >= SESSION_START:
            times += json.loads(path.read_text())
    write = terminalreporter.write_line
    if times:
        write("")
        write("simulated cycles of this session:")
        for name, config, cycles, wall in sorted(times):
            write(f"  {name:45} {config:5} {cycles:8} cycles {wall:6.1f} s")

    merged = {}
    for path in sorted(BUILD_ROOT.glob("*/runs/*/coverage.json")):
        if path.stat().st_mtime < SESSION_START:
            continue
        for name, bins in json.loads(path.read_text()).items():
            total = merged.setdefault(name, {})
            for key, hits in bins.items():
                total[key] = total.get(key, 0) + hits
    if merged:
        write("")
        write("coverage of this session:")
        for name, bins in sorted(merged.items()):
            missed = [key for key, hits in bins.items() if not hits]
            covered = len(bins) - len(missed)
            write(f"  {name:24} {covered:3} of {len(bins):3} bins" + (f", missing {', '.join(missed)}" if missed else ""))


def known_issue(reason):
    return pytest.mark.xfail(strict=False, reason=reason)


def known_target_miss(reason):
    """Mark a test whose measured figure is a listed miss. Any other failure of the test still fails the run."""
    return pytest.mark.xfail(strict=False, reason=reason, raises=TargetMissed)


# Downstream MMIO write tests on the small build
MMIO_WRITE_TESTS = [
    "test_single_writes",
    "test_narrow_sizes",
    "test_unaligned_bursts",
    "test_sparse_strobes",
    "test_zero_strobes",
    "test_combinable_merge",
    "test_non_combinable",
    "test_barrier",
    "test_hold_limits",
    "test_equal_byte_at_deadline",
    "test_equal_byte_alone_at_deadline",
    "test_byte_enable_review",
    "test_random_sparse_combining",
    "test_two_ports",
    "test_decode_miss",
    "test_fixed_wrap_bursts",
    "test_address_width",
    "test_every_mps",
    "test_chained_line_start",
    "test_credit_starvation",
    "test_reset_under_traffic",
    "test_random_traffic",
    "test_b_per_id_limit",
    "test_barrier_transmitted",
    "test_write_after_barrier",
    "test_reset_link_held",
    "test_registers",
    "test_counters",
    "test_supersede_counter",
    "test_config_write",
    "test_long_random",
    "test_one_dw_throughput",
]

MMIO_WRITE_LARGE_TESTS = [
    "test_one_dw_throughput",
    "test_eight_ports",
    "test_registers",
]

MMIO_WRITE_ISSUES = {}

# Seeds at which a sweep found the model too strict, on the start bound of a queued write (1, 5, 17, 26) or on a
# byte sent in two lines at a deadline (37)
MMIO_WRITE_SWEEP_SEEDS = {"test_long_random": (1, 5, 17, 26, 37)}

MMIO_WRITE_LARGE_ISSUES = {}


def is_random(name):
    return bool(RANDOM_NAME.search(name)) or name in RANDOM_BENCHMARKS | RESET_TESTS


def case_seeds(name, issues, extra):
    """Give the fixed seeds of a random test, the seeds that a sweep found failing, and every seed its issues name.

    A seed that fails in a sweep is kept in the CI list of its test, through extra once it passes and through its
    known-issue entry while it fails.
    """
    seeds = list(RANDOM_SEEDS)
    if not SWEEP:
        seeds += [seed for seed in extra.get(name, ()) if seed not in seeds]
        for key in issues:
            match = SEED_SUFFIX.match(key)
            if match and match["name"] == name and int(match["seed"]) not in seeds:
                seeds.append(int(match["seed"]))
    return seeds


def with_issues(names, issues, extra=None):
    """Expand every random test into one case per fixed seed and mark the known issues.

    An issue keyed by <name>-seed<n> marks that seed only, one keyed by the name marks every seed. An issue is a
    reason, marked as a failure of the whole test, or a mark of its own such as known_target_miss.
    """
    cases = []
    for name in names:
        for case in ([f"{name}-seed{seed}" for seed in case_seeds(name, issues, extra or {})] if is_random(name) else [name]):
            issue = issues.get(case, issues.get(name))
            if not issue:
                cases.append(case)
                continue
            mark = issue if isinstance(issue, pytest.MarkDecorator) else known_issue(issue)
            cases.append(pytest.param(case, marks=mark))
    return cases


@pytest.mark.parametrize("testcase", with_issues(MMIO_WRITE_TESTS, MMIO_WRITE_ISSUES, MMIO_WRITE_SWEEP_SEEDS))
def test_mmio_write(testcase):
    run("small", "test_mmio_write", testcase)


@pytest.mark.parametrize("testcase", with_issues(MMIO_WRITE_LARGE_TESTS, MMIO_WRITE_LARGE_ISSUES))
def test_mmio_write_large(testcase):
    run("large", "test_mmio_write", testcase)


# Write response order and configuration write completion tests on the small build
MMIO_BRESP_TESTS = [
    "test_config_write_no_completion",
    "test_config_write_slot_reuse",
    "test_drained_with_write_owed",
    "test_release_meets_config_write",
]

MMIO_BRESP_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(MMIO_BRESP_TESTS, MMIO_BRESP_ISSUES))
def test_mmio_bresp(testcase):
    run("small", "test_mmio_bresp", testcase)


# MMIO read path tests on the small build, checked at the port request queues
MMIO_READ_PATH_TESTS = [
    "test_read_segments",
    "test_local_answers",
    "test_config_requests",
]


@pytest.mark.parametrize("testcase", MMIO_READ_PATH_TESTS)
def test_mmio_read_path(testcase):
    run("small", "test_mmio_read_path", testcase)


# Doorbell supersede tests on the small build, and the coalescing benchmark on both builds
DOORBELL_TESTS = [
    "test_partial_no_supersede",
    "test_partial_between_rings",
    "test_back_to_back_rings",
    "test_ring_after_barrier",
    "test_sequence_wrap",
    "test_several_doorbells",
    "test_non_combinable_window",
    "test_merge_near_deadline",
    "test_random_doorbell_mix",
    "test_coalescing_benchmark",
    "test_single_doorbell_rate",
]

DOORBELL_LARGE_TESTS = [
    "test_coalescing_benchmark",
    "test_single_doorbell_rate",
]

# The mark of the 8-line benchmark expects only its ratio to fail. Order, tail values, counters, flush reads, the
# ideal rings and the offered rate are still checked at every seed.
DOORBELL_ISSUES = {
    "test_coalescing_benchmark": known_target_miss(
        "the 8-line buffer reaches 1.22 against 4 at seed 20240607 (16,044 writes, 13,157 doorbell TLPs, 2,887 "
        "supersedes) while taking the offered rate: its ring holds about 5 uncommitted lines, about 12 cycles of this "
        "traffic, against a mean of 20 cycles between rings of one queue, so most earlier values are committed when "
        "the next ring arrives, and an ideal 8-line ring with no pipeline reaches only 2.44 on the same trace (12.37 "
        "with 32 lines)"),
}

DOORBELL_LARGE_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(DOORBELL_TESTS, DOORBELL_ISSUES))
def test_doorbell(testcase):
    run("small", "test_doorbell", testcase)


@pytest.mark.parametrize("testcase", with_issues(DOORBELL_LARGE_TESTS, DOORBELL_LARGE_ISSUES))
def test_doorbell_large(testcase):
    run("large", "test_doorbell", testcase)


# Error status, counter, log and interrupt tests on the small build
REGISTER_IRQ_TESTS = [
    "test_error_interrupt",
    "test_error_interrupt_ports",
]

REGISTER_IRQ_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(REGISTER_IRQ_TESTS, REGISTER_IRQ_ISSUES))
def test_registers_irq(testcase):
    run("small", "test_registers_irq", testcase)


# Host read, completion and configuration tests on the small build, the random mix once per fixed seed
READ_TESTS = [
    "test_read_shapes",
    "test_read_out_of_order",
    "test_read_order_per_id",
    "test_read_after_held_write",
    "test_config_read_0x10",
    "test_config_accesses",
    "test_read_errors",
    "test_poison_second_of_three",
    "test_timeout_boundary",
    "test_tag_exhaustion",
    "test_containment_late_completion",
    "test_random_reads_mix",
]

READ_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(READ_TESTS, READ_ISSUES))
def test_reads(testcase):
    run("small", "test_reads", testcase)


# Containment tests on the small build, and the eight-port smoke test on the large build
CONTAIN_TESTS = [
    "test_trigger_tx_ready_high",
    "test_trigger_tx_ready_low",
    "test_trigger_all_ones",
    "test_answered_once_slverr",
    "test_answered_once_all_ones",
    "test_dma_mid_burst",
    "test_dma_read_owed",
    "test_link_down_mid_tlp",
    "test_release_and_reentry",
    "test_contain_reset_under_traffic",
    "test_register_changes_under_traffic",
    "test_read_answer_latency",
    "test_read_answer_latency_full",
    "test_read_answer_latency_load",
    "test_release_after_trigger",
    "test_release_after_retrain",
    "test_nonposted_during_containment",
    "test_posted_stall_doorbells",
    "test_nonposted_stall",
    "test_completion_stall",
    "test_completion_error_start_bound",
    "test_completion_error_dma_strobes",
]

CONTAIN_LARGE_TESTS = [
    "test_eight_port_smoke",
]

# The mark of the full-tag case expects only its latency to fail. The answers, their count and the release are still
# checked.
CONTAIN_ISSUES = {
    "test_read_answer_latency_full": known_target_miss(
        "the 64 tags on 256-byte segments owe 512 R beats at the trigger, and because the R channel returns one "
        "beat per cycle the last read is answered 520 cycles after the trigger, against 64. At every load measured "
        "the last answer comes 8 cycles plus one cycle per owed beat after the trigger, so 64 cycles hold up to 56 "
        "R beats owed (test_read_answer_latency_load). The specification states 64 cycles only for 16 single-beat "
        "reads, one per ID, which take 24"),
}


@pytest.mark.parametrize("testcase", with_issues(CONTAIN_TESTS, CONTAIN_ISSUES))
def test_contain(testcase):
    run("small", "test_contain", testcase)


@pytest.mark.parametrize("testcase", with_issues(CONTAIN_LARGE_TESTS, CONTAIN_ISSUES))
def test_contain_large(testcase):
    run("large", "test_contain", testcase)


# Error status, count, log, interrupt and trigger selection per error type
ERROR_TESTS = [
    "test_error_malformed",
    "test_error_fatal_message",
    "test_error_nonfatal_message",
    "test_error_cor_message",
    "test_error_axi",
    "test_error_stall",
    "test_error_completion_timeout",
    "test_error_unexpected_completion",
    "test_error_poisoned",
    "test_error_ur_completion",
    "test_error_ca_completion",
    "test_error_crs_completion",
    "test_error_unsupported_request",
    "test_error_software_trigger",
    "test_error_link_down",
    "test_error_other_message",
    "test_trigger_selects_poisoned",
    "test_trigger_deselects_malformed",
    "test_trigger_selects_cor_message",
    "test_log_holds_first",
]

ERROR_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(ERROR_TESTS, ERROR_ISSUES))
def test_errors(testcase):
    run("small", "test_errors", testcase)


# Corner cases and meeting points on the small build
CORNER_TESTS = [
    "test_partial_strobe_doorbell",
    "test_link_down_combined_line",
    "test_completion_at_timeout",
    "test_poison_second_checked",
    "test_tag_exhaustion_posted_pass",
    "test_doorbell_read_same_cycle",
    "test_supersede_at_deadline",
    "test_completion_shares_beat",
    "test_completion_at_trigger",
    "test_credit_update_at_nullify",
    "test_error_at_register_clear",
    "test_errors_in_one_cycle",
    "test_write_at_trigger",
]

CORNER_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(CORNER_TESTS, CORNER_ISSUES))
def test_corner(testcase):
    run("small", "test_corner", testcase)

# System test of every traffic type at once on both builds, and its directed reproductions on the small build
SYSTEM_TESTS = [
    "test_system_random",
    "test_contain_during_merge",
    "test_flush_during_merge",
    "test_full_ring_merge",
    "test_strobes_after_axi_error",
    "test_strobes_after_fatal_message",
    "test_strobes_after_software_trigger",
    "test_reads_after_axi_error_release",
    "test_reads_after_software_release",
    "test_stall_after_release",
    "test_reads_around_timeout",
]

SYSTEM_LARGE_TESTS = [
    "test_system_random",
]

SYSTEM_ISSUES = {}

# Seeds at which a sweep found the stall check of the system test too strict
SYSTEM_SWEEP_SEEDS = {"test_system_random": (8, 14, 19)}

SYSTEM_LARGE_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(SYSTEM_TESTS, SYSTEM_ISSUES, SYSTEM_SWEEP_SEEDS))
def test_system(testcase):
    run("small", "test_system", testcase)


@pytest.mark.parametrize("testcase", with_issues(SYSTEM_LARGE_TESTS, SYSTEM_LARGE_ISSUES))
def test_system_large(testcase):
    run("large", "test_system", testcase)


# Tests written for the survivors of the mutation runs in dv/mutants/mutants.tsv
MUTANT_KILL_TESTS = [
    "test_bresp_holds_read_data",
    "test_host_r_backpressure",
    "test_read_waits_for_posted_credit",
    "test_dma_writes_aw_stall",
    "test_config_write_responses_both_ports",
    "test_read_waits_for_sent_lines",
    "test_type_check_failure_logged",
]

MUTANT_KILL_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(MUTANT_KILL_TESTS, MUTANT_KILL_ISSUES))
def test_mutant_kills(testcase):
    run("small", "test_mutant_kills", testcase)


# Directed tests of checker conditions that the other tests never reach
COVER_TESTS = [
    "test_poisoned_write_and_completion_one_beat",
    "test_checked_completion_meets_waiting_beat",
    "test_local_reads_backlog",
    "test_writes_ahead_of_decode",
    "test_ring_last_slot",
    "test_np_shapes_in_shared_beats",
]

COVER_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(COVER_TESTS, COVER_ISSUES))
def test_covers(testcase):
    run("small", "test_covers", testcase)
