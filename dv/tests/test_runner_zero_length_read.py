# Zero-length read test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Zero-length reads after long reads, with the DW in either half of its 32-byte block
ZERO_LENGTH_TESTS = [
    "test_zero_length_upper_half",
    "test_zero_length_lower_half",
]

ZERO_LENGTH_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(ZERO_LENGTH_TESTS, ZERO_LENGTH_ISSUES))
def test_zero_length_read(testcase):
    run("small", "test_zero_length_read", testcase)


@pytest.mark.parametrize("testcase", with_issues(ZERO_LENGTH_TESTS, ZERO_LENGTH_ISSUES))
def test_zero_length_read_large(testcase):
    run("large", "test_zero_length_read", testcase)
