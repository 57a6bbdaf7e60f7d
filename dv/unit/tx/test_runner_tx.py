# Transmit unit testbench runner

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

TESTS = [
    "test_random_mix",
    "test_long_runs",
    "test_one_dw_rate",
    "test_multi_beat_rate",
    "test_credit_wait",
    "test_chain_wait",
]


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
    runner.build(
        sources=sources(),
        hdl_toplevel="odr_tx_tb",
        build_dir=BUILD_DIR,
        build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                    "--x-initial", "unique", "-CFLAGS", "-O2"],
    )
    return runner


@pytest.mark.parametrize("testcase", TESTS)
def test_unit_tx(testcase):
    runner = build()
    results = runner.test(
        hdl_toplevel="odr_tx_tb",
        test_module="test_odr_tx",
        test_dir=UNIT,
        build_dir=BUILD_DIR,
        testcase=testcase,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        results_xml=str(BUILD_DIR / f"{testcase}.xml"),
    )

    # Fail a run that executed no test, e.g. after a renamed testcase
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {total} run, {failed} failed"
