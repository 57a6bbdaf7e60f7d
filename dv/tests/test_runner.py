# Odemira-RC simulation runner

import functools
import json
import os
import re
import sys
import threading
import time
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
TESTS = Path(__file__).resolve().parent
BUILD_ROOT = Path(os.environ.get("ODR_BUILD_DIR", REPO / "build" / "sim")).resolve()
FILELIST = Path(os.environ.get("ODR_FILELIST", REPO / "rtl" / "odr.f")).resolve()
HARNESS = REPO / "dv" / "tb" / "odr_tb.sv"
CHECKERS = sorted((REPO / "dv" / "checkers").glob("*.sv"))
SEED = int(os.environ.get("ODR_SEED", "20240607"))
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
    "-CFLAGS",
    "-O2",
]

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


def up_to_date(config):
    binary = BUILD_ROOT / config / "odr_tb"
    if not binary.exists():
        return False
    sources = [*design_files(FILELIST), HARNESS, *CHECKERS, Path(__file__)]
    return all(source.stat().st_mtime < binary.stat().st_mtime for source in sources if source.exists())


@functools.cache
def build(config):
    runner = get_runner("verilator")
    if up_to_date(config):
        print(f"reusing the {config} build in {BUILD_ROOT / config}", flush=True)
        return runner
    print(f"building {config} configuration in {BUILD_ROOT / config}", flush=True)
    runner.build(
        sources=[HARNESS, *CHECKERS],
        build_args=BUILD_ARGS,
        parameters=CONFIGS[config],
        hdl_toplevel="odr_tb",
        build_dir=BUILD_ROOT / config,
        timescale=("1ns", "1ps"),
    )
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


def run(config, module, testcase, seed=SEED):
    runner = build(config)
    print(f"running {module}.{testcase} on the {config} build, seed {seed}", flush=True)
    started = time.time()
    test_dir = BUILD_ROOT / config / "runs" / f"{module}.{testcase}"
    try:
        results = runner.test(
            hdl_toplevel_lang="verilog",
            test_module=module,
            testcase=testcase,
            hdl_toplevel="odr_tb",
            build_dir=BUILD_ROOT / config,
            test_dir=test_dir,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env={"ODR_SEED": str(seed)},
        )
    finally:
        report_cycles(f"{module}.{testcase}", config, test_dir, started)

    # Fail a run that executed no test, e.g. after a renamed testcase
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{module}.{testcase}: {total} run, {failed} failed"


def prebuild(session):
    """Build every configuration that the selected tests need, in parallel."""
    configs = {"large" if "large" in item.name else "small" for item in session.items}
    stale = [config for config in sorted(configs) if not up_to_date(config)]
    if len(stale) < 2:
        return
    threads = [threading.Thread(target=build, args=(config,)) for config in stale]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


@pytest.fixture(scope="session", autouse=True)
def coverage_summary(request):
    started = time.time()
    prebuild(request.session)
    yield
    capture = request.config.pluginmanager.getplugin("capturemanager")
    if RUN_TIMES:
        with capture.global_and_fixture_disabled():
            print("\nsimulated cycles of this session:")
            for name, config, cycles, wall in RUN_TIMES:
                print(f"  {name:45} {config:5} {cycles:8} cycles {wall:6.1f} s")
    merged = {}
    for path in sorted(BUILD_ROOT.glob("*/runs/*/coverage.json")):
        if path.stat().st_mtime < started:
            continue
        for name, bins in json.loads(path.read_text()).items():
            total = merged.setdefault(name, {})
            for key, hits in bins.items():
                total[key] = total.get(key, 0) + hits
    if not merged:
        return

    # Print past the output capture so that the summary shows in a plain run
    with capture.global_and_fixture_disabled():
        print("\ncoverage of this session:")
        for name, bins in sorted(merged.items()):
            missed = [key for key, hits in bins.items() if not hits]
            covered = len(bins) - len(missed)
            print(f"  {name:24} {covered:3} of {len(bins):3} bins" + (f", missing {', '.join(missed)}" if missed else ""))


def known_issue(reason):
    return pytest.mark.xfail(strict=False, reason=reason)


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
    "test_byte_enable_review",
    "test_random_sparse_combining",
    "test_two_ports",
    "test_decode_miss",
    "test_fixed_wrap_bursts",
    "test_address_width",
    "test_every_mps",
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
]

MMIO_WRITE_LARGE_TESTS = [
    "test_one_dw_throughput",
    "test_eight_ports",
    "test_registers",
]

MMIO_WRITE_ISSUES = {
    "test_long_random": "port 1 byte 0x4001003b9a, hold 2, starts 20 idle cycles after its latest commit or credit "
                        "return, bound 16",
    "test_eight_ports": "port 1 byte 0x910032ce, hold 4, starts 18 idle cycles after its latest commit or credit "
                        "return, bound 16",
    "test_one_dw_throughput": "large build line store: once the data pointer falls behind the open line, every line "
                              "needs a RAM write and a RAM read in the single-port store, so 0.5 MWr per cycle",
    "test_config_write": "configuration window is not built in this release, no CfgWr0 is sent",
}


def with_issues(names, issues):
    return [pytest.param(name, marks=known_issue(issues[name])) if name in issues else name for name in names]


@pytest.mark.parametrize("testcase", with_issues(MMIO_WRITE_TESTS, MMIO_WRITE_ISSUES))
def test_mmio_write(testcase):
    run("small", "test_mmio_write", testcase)


@pytest.mark.parametrize("testcase", with_issues(MMIO_WRITE_LARGE_TESTS, MMIO_WRITE_ISSUES))
def test_mmio_write_large(testcase):
    run("large", "test_mmio_write", testcase)


# Doorbell supersede tests on the small build, and the coalescing benchmark on both builds
DOORBELL_TESTS = [
    "test_partial_no_supersede",
    "test_partial_between_rings",
    "test_back_to_back_rings",
    "test_ring_after_barrier",
    "test_sequence_wrap",
    "test_several_doorbells",
    "test_non_combinable_window",
    "test_random_doorbell_mix",
    "test_coalescing_benchmark",
]

DOORBELL_LARGE_TESTS = [
    "test_coalescing_benchmark",
]

DOORBELL_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(DOORBELL_TESTS, DOORBELL_ISSUES))
def test_doorbell(testcase):
    run("small", "test_doorbell", testcase)


@pytest.mark.parametrize("testcase", with_issues(DOORBELL_LARGE_TESTS, DOORBELL_ISSUES))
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
