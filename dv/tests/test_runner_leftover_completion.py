# Leftover completion test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Completions left over from the previous request of a reused tag index, on the small build
LEFTOVER_TESTS = [
    "test_leftover_completion",
    "test_leftover_completion_at_timeout",
    "test_leftover_completion_before_send",
]

LEFTOVER_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(LEFTOVER_TESTS, LEFTOVER_ISSUES))
def test_leftover_completion(testcase):
    run("small", "test_leftover_completion", testcase)
