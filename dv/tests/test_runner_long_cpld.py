# Long completion test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# CplDs whose end beat comes after their Length, with the malformed-TLP error masked from the trigger and not
LONG_CPLD_TESTS = [
    "test_long_cpld_masked",
    "test_long_cpld_contains",
    "test_long_cpld_end_held",
]

# One case on the large build
LONG_CPLD_LARGE_TESTS = [
    "test_long_cpld_nine_past_at_dw0",
]

LONG_CPLD_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(LONG_CPLD_TESTS, LONG_CPLD_ISSUES))
def test_long_cpld(testcase):
    run("small", "test_long_cpld", testcase)


@pytest.mark.parametrize("testcase", with_issues(LONG_CPLD_LARGE_TESTS, LONG_CPLD_ISSUES))
def test_long_cpld_large(testcase):
    run("large", "test_long_cpld", testcase)
