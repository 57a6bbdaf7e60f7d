# Checker corner case test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Cases that the bound checkers must accept, with the outcome checked at the ports
CHECKER_TESTS = [
    "test_link_down_withdraws_waiting_beat",
    "test_trigger_after_config_write_beat",
]

CHECKER_LARGE_TESTS = [
    "test_link_down_withdraws_waiting_beat",
]

CHECKER_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(CHECKER_TESTS, CHECKER_ISSUES))
def test_checker_cases(testcase):
    run("small", "test_checker_cases", testcase)


@pytest.mark.parametrize("testcase", with_issues(CHECKER_LARGE_TESTS, CHECKER_ISSUES))
def test_checker_cases_large(testcase):
    run("large", "test_checker_cases", testcase)
