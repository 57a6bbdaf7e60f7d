# Containment unit test runner

import sys
from pathlib import Path

import pytest
from unit_bench import ROOT, UnitBench

HERE = Path(__file__).resolve().parent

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

BENCH = UnitBench("contain", "tb_contain", "test_odr_contain", [ROOT / source for source in SOURCES],
                  "contain_unit", [HERE])


def run(testcase, seed=1):
    BENCH.run(testcase, f"{testcase}_seed{seed}", seed)


@pytest.mark.parametrize("testcase", TESTS)
def test_contain(testcase):
    run(testcase)


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-v", *sys.argv[1:]]))
