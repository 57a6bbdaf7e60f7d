# Completion tracker test runner

import fcntl
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD_ROOT = Path(os.environ.get("ODR_BUILD_DIR", ROOT / "build")) / "cpl_unit"

# Random tests run once per seed, and each seed is part of the test name
SEEDS = [1, 2, 3]
TESTS = [
    "test_single_reads",
    "test_narrow_reads",
    "test_config",
    "test_unexpected",
    "test_status",
    "test_header_lookup",
    "test_error_all_ones",
    "test_fence",
    "test_timeout",
    "test_timeout_sweep",
    "test_tag_exhaustion",
    "test_contain_latency",
    "test_contain_release",
    "test_idle_waits_for_late_completion",
    "test_read_rate",
    "test_cfg_write_meets_read_return",
]
RANDOM_TESTS = ["test_random_reads"]

SOURCES = [
    "rtl/pkg/odr_pkg.sv",
    "rtl/if/odr_axi_if.sv",
    "rtl/if/odr_np_if.sv",
    "rtl/if/odr_npreq_if.sv",
    "rtl/if/odr_cplin_if.sv",
    "rtl/if/odr_rd_if.sv",
    "rtl/if/odr_rdord_if.sv",
    "rtl/if/odr_seq_if.sv",
    "rtl/if/odr_ctl_if.sv",
    "rtl/if/odr_err_if.sv",
    "rtl/lib/odr_fifo.sv",
    "rtl/lib/odr_skid.sv",
    "rtl/lib/odr_rr_arb.sv",
    "rtl/lib/odr_spram.sv",
    "rtl/cpl/odr_cpl_pkg.sv",
    "rtl/cpl/odr_cpl_intake.sv",
    "rtl/cpl/odr_cpl_lookup.sv",
    "rtl/cpl/odr_cpl_check.sv",
    "rtl/cpl/odr_cpl_fence.sv",
    "rtl/cpl/odr_cpl_rdout.sv",
    "rtl/cpl/odr_cpl_tags.sv",
    "rtl/cpl/odr_cpl_lists.sv",
    "rtl/cpl/odr_cpl_select.sv",
    "rtl/cpl/odr_cpl_scan.sv",
    "rtl/cpl/odr_cpl_wdone.sv",
    "rtl/cpl/odr_cpl_report.sv",
    "rtl/cpl/odr_cpl.sv",
    "rtl/cpl/odr_rdret.sv",
    "dv/checkers/odr_lib_checkers.sv",
    "dv/checkers/odr_cpl_checker.sv",
    "dv/checkers/odr_rdret_checker.sv",
    "dv/unit/cpl/tb_cpl.sv",
]

# Count lines, branches and cover properties in every run, unless ODR_COVERAGE is 0
COVERAGE = [str(ROOT / "dv" / "coverage.vlt"), "--coverage-line", "--coverage-user"] \
    if os.environ.get("ODR_COVERAGE", "1") != "0" else []

_runner = {}


def build():
    """Build the testbench once per session."""
    directory = BUILD_ROOT / "tb"
    if "tb" not in _runner:
        print(f"cpl: building the testbench in {directory}", flush=True)
        runner = get_runner("verilator")

        # Build under a file lock, so that parallel workers share one build
        BUILD_ROOT.mkdir(parents=True, exist_ok=True)
        with open(BUILD_ROOT / "tb.lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            runner.build(
                sources=[ROOT / source for source in SOURCES],
                hdl_toplevel="tb_cpl",
                build_args=[*COVERAGE, "--assert", "-Wno-fatal", "-CFLAGS", "-O2"],
                build_dir=directory,
            )
        _runner["tb"] = runner
    return directory, _runner["tb"]


def run(testcase, seed=1):
    directory, runner = build()
    name = f"{testcase}_seed{seed}"
    print(f"cpl: running {testcase} with seed {seed}", flush=True)
    results = runner.test(
        test_module="test_cpl",
        testcase=testcase,
        hdl_toplevel="tb_cpl",
        build_dir=directory,
        test_dir=directory / name,
        test_args=[],
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed + 1}"],
        extra_env={"PYTHONPATH": str(HERE), "CPL_SEED": str(seed)},
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{name} failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_cpl(testcase):
    run(testcase)


@pytest.mark.parametrize("seed", SEEDS, ids=[f"seed{seed}" for seed in SEEDS])
@pytest.mark.parametrize("testcase", RANDOM_TESTS)
def test_cpl_random(testcase, seed):
    run(testcase, seed)


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-v", *sys.argv[1:]]))
