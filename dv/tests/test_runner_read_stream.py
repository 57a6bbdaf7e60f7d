# Read stream test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Host reads of 2 to 8 beats inside one segment with RREADY high, beside CplDs of other segments, once per fixed seed
READ_STREAM_TESTS = [
    "test_read_stream_random",
]

READ_STREAM_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(READ_STREAM_TESTS, READ_STREAM_ISSUES))
def test_read_stream(testcase):
    run("small", "test_read_stream", testcase)


@pytest.mark.parametrize("testcase", with_issues(READ_STREAM_TESTS, READ_STREAM_ISSUES))
def test_read_stream_large(testcase):
    run("large", "test_read_stream", testcase)
