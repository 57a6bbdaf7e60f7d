# Short completion test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# CplDs whose end beat comes before their Length, with the malformed-TLP error masked from the trigger
SHORT_CPLD_TESTS = [
    "test_short_final_cpld",
    "test_short_first_of_two",
    "test_short_middle_of_three",
]

SHORT_CPLD_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(SHORT_CPLD_TESTS, SHORT_CPLD_ISSUES))
def test_short_cpld(testcase):
    run("small", "test_short_cpld", testcase)


@pytest.mark.parametrize("testcase", with_issues(SHORT_CPLD_TESTS, SHORT_CPLD_ISSUES))
def test_short_cpld_large(testcase):
    run("large", "test_short_cpld", testcase)
