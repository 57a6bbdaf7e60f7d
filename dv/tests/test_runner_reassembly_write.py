# Reassembly write test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# CplDs written into the reassembly buffer back to back and read out at once, on both builds at three fixed seeds
# The large build runs the first seed only, to keep its simulation time in bounds
REASSEMBLY_WRITE_SEEDS = (20240607, 11, 12)
REASSEMBLY_WRITE_NAMES = (
    "test_split_at_every_boundary",
    "test_final_cpld_read_out",
    "test_reads_in_flight",
    "test_short_cpld_before_good",
)
REASSEMBLY_WRITE_TESTS = [f"{name}-seed{seed}" for name in REASSEMBLY_WRITE_NAMES for seed in REASSEMBLY_WRITE_SEEDS]
REASSEMBLY_WRITE_LARGE_TESTS = [f"{name}-seed{REASSEMBLY_WRITE_SEEDS[0]}" for name in REASSEMBLY_WRITE_NAMES]

REASSEMBLY_WRITE_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(REASSEMBLY_WRITE_TESTS, REASSEMBLY_WRITE_ISSUES))
def test_reassembly_write(testcase):
    run("small", "test_reassembly_write", testcase)


@pytest.mark.parametrize("testcase", with_issues(REASSEMBLY_WRITE_LARGE_TESTS, REASSEMBLY_WRITE_ISSUES))
def test_reassembly_write_large(testcase):
    run("large", "test_reassembly_write", testcase)
