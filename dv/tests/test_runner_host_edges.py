# Host write edge case test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Host write edge cases on the small build
HOST_EDGE_TESTS = [
    "test_ring_after_line_left",
    "test_ring_fill_with_credits_withheld",
    "test_aw_burst_with_w_held",
]

HOST_EDGE_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(HOST_EDGE_TESTS, HOST_EDGE_ISSUES))
def test_host_edges(testcase):
    run("small", "test_host_edges", testcase)
