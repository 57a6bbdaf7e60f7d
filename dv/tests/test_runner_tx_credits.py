# Transmit credit test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Requests held for NP credits while posted lines pass them, and falls of link_up on the transmit stream
TX_CREDIT_TESTS = [
    "test_np_wait_lines_x1",
    "test_np_wait_lines_x2",
    "test_np_wait_lines_x3",
    "test_np_wait_lines_x4",
    "test_np_wait_lines_x5",
    "test_np_wait_lines_x8",
    "test_np_wait_burst_return",
    "test_np_wait_trickle_return",
    "test_np_wait_overlap",
    "test_link_down_posted_mid_tlp",
    "test_link_down_posted_waiting",
    "test_link_down_nonposted_waiting",
    "test_link_blip_posted_mid_tlp",
    "test_link_blip_nonposted_waiting",
    "test_contain_credits_random",
]

# The held requests against the 32-line ring of the large build, and the random test of both builds
TX_CREDIT_LARGE_TESTS = [name for name in TX_CREDIT_TESTS if name.startswith(("test_np_wait", "test_contain"))]

TX_CREDIT_ISSUES = {}

TX_CREDIT_LARGE_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(TX_CREDIT_TESTS, TX_CREDIT_ISSUES))
def test_tx_credits(testcase):
    run("small", "test_tx_credits", testcase)


@pytest.mark.parametrize("testcase", with_issues(TX_CREDIT_LARGE_TESTS, TX_CREDIT_LARGE_ISSUES))
def test_tx_credits_large(testcase):
    run("large", "test_tx_credits", testcase)
