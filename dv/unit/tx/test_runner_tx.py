# Transmit unit testbench runner

import fcntl
import functools
import os
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[3]
UNIT = Path(__file__).resolve().parent
BUILD_DIR = Path(os.environ.get("ODR_BUILD_DIR", REPO / "build" / "sim")).resolve() / "unit_tx"
SEED = int(os.environ.get("ODR_SEED", "1"))
COVERAGE = [str(REPO / "dv" / "coverage.vlt"), "--coverage-line", "--coverage-user"] \
    if os.environ.get("ODR_COVERAGE", "1") != "0" else []

# Tests with random stimulus run once per seed in this list, as <name>-seed<n>
RANDOM_SEEDS = (1, 2, 3)

TESTS = [
    ("test_odr_tx", "test_random_mix", 0),
    ("test_odr_tx", "test_long_runs", 0),
    ("test_odr_tx", "test_one_dw_rate", 0),
    ("test_odr_tx", "test_multi_beat_rate", 0),
    ("test_odr_tx", "test_credit_wait", 0),
    ("test_odr_tx", "test_chain_wait", 0),
    ("test_odr_tx_sources", "test_p_pass_np", 0),
    ("test_odr_tx_sources", "test_stall_timer", 0),
    ("test_odr_tx_sources", "test_nullify_waiting", 0),
    ("test_odr_tx_sources", "test_np_after_posted", 0),
    ("test_odr_tx_sources", "test_np_stamp_held", 0),
    ("test_odr_tx_sources", "test_nullify_across_link_down", 0),
    ("test_odr_tx_sources", "test_np_reached_in_wait", 0),
    ("test_odr_tx_sources", "test_link_down_mid_stream", 0),
    ("test_odr_tx_sources", "test_link_blip_held", 0),
]
TESTS += [("test_odr_tx_sources", name, seed)
          for name in ("test_np_encode", "test_np_stamp", "test_np_credit", "test_cpl_stamp",
                       "test_cpl_pass_np", "test_cpl_credit", "test_contain_in_progress")
          for seed in RANDOM_SEEDS]
TESTS += [("test_odr_tx_refund", name, seed)
          for name in ("test_refund_contain_posted", "test_refund_contain_nonposted",
                       "test_refund_contain_completion", "test_refund_link_after_contain",
                       "test_refund_contain_after_link", "test_refund_contain_late_after_blip",
                       "test_refund_blip_at_nullified_end")
          for seed in RANDOM_SEEDS]


# Known design faults, kept in the suite as expected failures
ISSUES = {}


def case_id(entry):
    _, name, seed = entry
    return f"{name}-seed{seed}" if seed else name


def sources():
    rtl = REPO / "rtl"
    files = [rtl / "pkg" / "odr_pkg.sv"]
    files += sorted((rtl / "if").glob("*.sv"))
    files += sorted((rtl / "lib").glob("*.sv"))
    files += [rtl / "tx" / name for name in (rtl / "tx" / "tx.f").read_text().split()]
    files += [REPO / "dv" / "checkers" / "odr_tx_checker.sv"]
    files += [REPO / "dv" / "checkers" / "odr_lib_checkers.sv"]
    files += [UNIT / "odr_tx_tb.sv"]
    return files


@functools.cache
def build():
    runner = get_runner("verilator")
    print(f"building the transmit unit testbench in {BUILD_DIR}", flush=True)

    # Build under a file lock, so that parallel workers share one build
    BUILD_DIR.parent.mkdir(parents=True, exist_ok=True)
    with open(BUILD_DIR.parent / f"{BUILD_DIR.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=sources(),
            hdl_toplevel="odr_tx_tb",
            build_dir=BUILD_DIR,
            build_args=[*COVERAGE, "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                        "--x-initial", "unique", "-CFLAGS", "-O2"],
        )
    return runner


def cases():
    for entry in TESTS:
        reason = ISSUES.get(entry[1])
        marks = [pytest.mark.xfail(strict=False, reason=reason)] if reason else []
        yield pytest.param(*entry, marks=marks, id=case_id(entry))


@pytest.mark.parametrize("module,testcase,stimulus", list(cases()))
def test_unit_tx(module, testcase, stimulus):
    runner = build()
    print(f"running {module}.{testcase}, stimulus seed {stimulus}, simulator seed {SEED}", flush=True)
    results = runner.test(
        hdl_toplevel="odr_tx_tb",
        test_module=module,
        test_dir=BUILD_DIR / "runs" / f"{testcase}-{stimulus}",
        build_dir=BUILD_DIR,
        testcase=testcase,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        extra_env={"ODR_TX_STIMULUS": str(stimulus), "PYTHONPATH": str(UNIT)},
    )

    # Fail a run that executed no test, e.g. after a renamed testcase
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {total} run, {failed} failed"
