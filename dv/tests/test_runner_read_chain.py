# Read chain test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import SWEEP, RANDOM_SEEDS, run, with_issues  # noqa: E402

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

# Known issues of the read chain cases
READ_CHAIN_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(READ_CHAIN_CASES, READ_CHAIN_ISSUES))
def test_read_chain(testcase):
    run("small", "test_read_chain", testcase)


@pytest.mark.parametrize("testcase", with_issues(READ_CHAIN_LARGE_CASES, READ_CHAIN_ISSUES))
def test_read_chain_large(testcase):
    run("large", "test_read_chain", testcase)
