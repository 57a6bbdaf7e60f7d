# Inbound path test runner

import fcntl
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD_ROOT = Path(os.environ.get("ODR_BUILD_DIR", ROOT / "build")) / "rx_unit"

TESTS = [
    "test_cut_write_then_start",
    "test_cut_write_behind_held_beats",
    "test_cut_at_dw4_start",
    "test_cut_completion_judged_with_zero_data",
]

SOURCES = [
    "rtl/pkg/odr_pkg.sv",
    "rtl/if/odr_axi_if.sv",
    "rtl/if/odr_tlp_if.sv",
    "rtl/if/odr_cplin_if.sv",
    "rtl/if/odr_msi_if.sv",
    "rtl/if/odr_ctl_if.sv",
    "rtl/if/odr_err_if.sv",
    "rtl/lib/odr_fifo.sv",
    "rtl/lib/odr_skid.sv",
    "rtl/lib/odr_spram.sv",
    "rtl/lib/odr_dw_rotate.sv",
]

BENCH_SOURCES = [
    "dv/checkers/odr_lib_checkers.sv",
    "dv/checkers/odr_rx_checker.sv",
    "dv/unit/rx/tb_rx.sv",
]

# Count lines, branches and cover properties in every run, unless ODR_COVERAGE is 0
COVERAGE = [str(ROOT / "dv" / "coverage.vlt"), "--coverage-line", "--coverage-user"] \
    if os.environ.get("ODR_COVERAGE", "1") != "0" else []

_runner = {}


def sources():
    """Give the shared sources, the inbound path in the order of its file list, then the bench."""
    rx = ROOT / "rtl" / "rx"
    files = [ROOT / source for source in SOURCES]
    files += [rx / name for name in (rx / "rx.f").read_text().split()]
    return files + [ROOT / source for source in BENCH_SOURCES]


def build():
    """Build the testbench once per session."""
    directory = BUILD_ROOT / "tb"
    if "tb" not in _runner:
        print(f"rx: building the testbench in {directory}", flush=True)
        runner = get_runner("verilator")

        # Build under a file lock, so that parallel workers share one build
        BUILD_ROOT.mkdir(parents=True, exist_ok=True)
        with open(BUILD_ROOT / "tb.lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            runner.build(
                sources=sources(),
                hdl_toplevel="tb_rx",
                build_args=[*COVERAGE, "--assert", "-Wno-fatal", "-CFLAGS", "-O2"],
                build_dir=directory,
            )
        _runner["tb"] = runner
    return directory, _runner["tb"]


def run(testcase, seed=1):
    directory, runner = build()
    name = f"{testcase}_seed{seed}"
    print(f"rx: running {testcase} with seed {seed}", flush=True)
    results = runner.test(
        test_module="test_rx",
        testcase=testcase,
        hdl_toplevel="tb_rx",
        build_dir=directory,
        test_dir=directory / name,
        test_args=[],
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed + 1}"],
        extra_env={"PYTHONPATH": os.pathsep.join(str(path) for path in (
            HERE, ROOT / "dv" / "tb", ROOT / "dv" / "model"))},
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{name} failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_rx(testcase):
    run(testcase)


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-v", *sys.argv[1:]]))
