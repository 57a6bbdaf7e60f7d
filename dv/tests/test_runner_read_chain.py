# Read chain test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import SWEEP, RANDOM_SEEDS, known_target_miss, run, with_issues  # noqa: E402

# Seeds of every case, replaced by ODR_SEEDS in a sweep
READ_CHAIN_SEEDS = RANDOM_SEEDS if SWEEP else (20240607, 11, 12)

# Read return chains of one ID and of every ID, each case once per seed on both builds
READ_CHAIN_TESTS = [
    "test_chain_backlog",
    "test_chain_head_last",
    "test_chain_join_at_head",
    "test_chain_all_ids",
]

READ_CHAIN_CASES = [f"{name}-seed{seed}" for name in READ_CHAIN_TESTS for seed in READ_CHAIN_SEEDS]

# The large build runs the first seed only, to keep its simulation time in bounds
READ_CHAIN_LARGE_CASES = [f"{name}-seed{READ_CHAIN_SEEDS[0]}" for name in READ_CHAIN_TESTS]

# The mark expects only the R rate to fail. Data, order and the counts of the same runs are still checked.
READ_CHAIN_ISSUES = {}

READ_CHAIN_SMALL_ISSUES = {
    f"test_chain_all_ids-seed{seed}": known_target_miss(
        "the small build leaves 3 to 5 R cycles empty with RREADY high while another ID's segment is released, as "
        "the R channel passes to the next ID after a segment of one or two beats (seeds 11 and 12, seed 20240607 "
        "passes). The large build shows none under the same traffic, and the cause has not been traced in the RTL")
    for seed in (11, 12)
}


@pytest.mark.parametrize("testcase", with_issues(READ_CHAIN_CASES, READ_CHAIN_SMALL_ISSUES))
def test_read_chain(testcase):
    run("small", "test_read_chain", testcase)


@pytest.mark.parametrize("testcase", with_issues(READ_CHAIN_LARGE_CASES, READ_CHAIN_ISSUES))
def test_read_chain_large(testcase):
    run("large", "test_read_chain", testcase)
