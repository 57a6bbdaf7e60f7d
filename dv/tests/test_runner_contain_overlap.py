# Shared-beat containment test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Cases A and B and the sweep of every pair around the shared beat, on the small build
CONTAIN_OVERLAP_TESTS = [
    "test_case_a_link_down",
    "test_case_a_software_trigger",
    "test_case_b_link_down",
    "test_case_b_software_trigger",
    "test_sweep_cpld_cpld",
    "test_sweep_mwr_mwr",
    "test_sweep_mwr_cpld",
    "test_sweep_cpld_mwr",
]

# Cases A and B on the large build
CONTAIN_OVERLAP_LARGE_TESTS = [
    "test_case_a_link_down",
    "test_case_a_software_trigger",
    "test_case_b_link_down",
    "test_case_b_software_trigger",
]

CONTAIN_OVERLAP_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(CONTAIN_OVERLAP_TESTS, CONTAIN_OVERLAP_ISSUES))
def test_contain_overlap(testcase):
    run("small", "test_contain_overlap", testcase)


@pytest.mark.parametrize("testcase", with_issues(CONTAIN_OVERLAP_LARGE_TESTS, CONTAIN_OVERLAP_ISSUES))
def test_contain_overlap_large(testcase):
    run("large", "test_contain_overlap", testcase)
