# Upstream fence queue test runner

import sys
from pathlib import Path

import pytest
from unit_bench import ROOT, UnitBench

HERE = Path(__file__).resolve().parent

# Eight tags, so that the random test fills the queue and wraps its pointers often
TAGS = 8

# Random tests run once per seed, and each seed is part of the test name
SEEDS = [1, 2, 3]
TESTS = [
    "test_pass_at_push",
    "test_half_range",
    "test_back_to_back",
    "test_wait_release",
    "test_wr_stays_passed",
    "test_msi_stays_passed",
    "test_registers_only",
    "test_contained",
    "test_full_queue",
]
RANDOM_TESTS = ["test_random"]

SOURCES = [
    "rtl/pkg/odr_pkg.sv",
    "rtl/cpl/odr_cpl_fence.sv",
]

BENCH = UnitBench("cpl fence", "odr_cpl_fence", "test_cpl_fence", [ROOT / source for source in SOURCES],
                  "cpl_fence_unit", [HERE])


def run(testcase, seed=1):
    BENCH.run(testcase, f"{testcase}_seed{seed}", seed, config=f"tags{TAGS}", parameters={"TAGS": TAGS},
              env={"FENCE_SEED": str(seed)})


@pytest.mark.parametrize("testcase", TESTS)
def test_cpl_fence(testcase):
    run(testcase)


@pytest.mark.parametrize("seed", SEEDS, ids=[f"seed{seed}" for seed in SEEDS])
@pytest.mark.parametrize("testcase", RANDOM_TESTS)
def test_cpl_fence_random(testcase, seed):
    run(testcase, seed)


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-v", *sys.argv[1:]]))
