# Containment unit test runner

import fcntl
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD_ROOT = Path(os.environ.get("ODR_BUILD_DIR", ROOT / "build")) / "contain_unit"

TESTS = [
    "test_check_error_after_trigger",
    "test_check_error_order_sweep",
    "test_check_error_at_status_clear",
    "test_check_error_at_log_clear",
]

SOURCES = [
    "rtl/pkg/odr_pkg.sv",
    "rtl/if/odr_ctl_if.sv",
    "rtl/if/odr_err_if.sv",
    "rtl/contain/odr_contain.sv",
    "dv/checkers/odr_contain_checker.sv",
    "dv/unit/contain/tb_contain.sv",
]

# Count lines, branches and cover properties in every run, unless ODR_COVERAGE is 0
COVERAGE = [str(ROOT / "dv" / "coverage.vlt"), "--coverage-line", "--coverage-user"] \
    if os.environ.get("ODR_COVERAGE", "1") != "0" else []

_runner = {}


def build():
    """Build the testbench once per session."""
    directory = BUILD_ROOT / "tb"
    if "tb" not in _runner:
        print(f"contain: building the testbench in {directory}", flush=True)
        runner = get_runner("verilator")

        # Build under a file lock, so that parallel workers share one build
        BUILD_ROOT.mkdir(parents=True, exist_ok=True)
        with open(BUILD_ROOT / "tb.lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            runner.build(
                sources=[ROOT / source for source in SOURCES],
                hdl_toplevel="tb_contain",
                build_args=[*COVERAGE, "--assert", "-Wno-fatal", "-CFLAGS", "-O2"],
                build_dir=directory,
            )
        _runner["tb"] = runner
    return directory, _runner["tb"]


def run(testcase, seed=1):
    directory, runner = build()
    name = f"{testcase}_seed{seed}"
    print(f"contain: running {testcase} with seed {seed}", flush=True)
    results = runner.test(
        test_module="test_odr_contain",
        testcase=testcase,
        hdl_toplevel="tb_contain",
        build_dir=directory,
        test_dir=directory / name,
        test_args=[],
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed + 1}"],
        extra_env={"PYTHONPATH": str(HERE)},
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{name} failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_contain(testcase):
    run(testcase)


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-v", *sys.argv[1:]]))
