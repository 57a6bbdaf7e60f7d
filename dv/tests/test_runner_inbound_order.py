# Inbound order test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Beat offsets, NP queue limit, containment around a request behind a write and held BRESPs, on the small build
INBOUND_ORDER_TESTS = [
    "test_write_then_read_offsets",
    "test_write_then_msix_offsets",
    "test_write_then_completion_offsets",
    "test_msix_then_read_offsets",
    "test_msix_then_completion_offsets",
    "test_order_random_mix",
    "test_entry_pairs_in_shared_beats",
    "test_np_queue_at_limit",
    "test_np_burst_within_credits",
    "test_malformed_trigger_around_request",
    "test_software_trigger_around_request",
    "test_software_trigger_around_answered_request",
    "test_link_down_around_request",
    "test_short_link_down_around_request",
    "test_release_with_full_queue",
    "test_short_link_down_behind_stalled_writes",
    "test_link_down_with_requests_offered",
    "test_held_bresp_random",
]

# Held BRESPs on both builds
INBOUND_ORDER_LARGE_TESTS = [
    "test_held_bresp_random",
]

INBOUND_ORDER_ISSUES = {}

INBOUND_ORDER_LARGE_ISSUES = {}

# Seeds of the held BRESP mix beside the fixed three
INBOUND_ORDER_SEEDS = {"test_held_bresp_random": (1, 2, 3)}


@pytest.mark.parametrize("testcase", with_issues(INBOUND_ORDER_TESTS, INBOUND_ORDER_ISSUES, INBOUND_ORDER_SEEDS))
def test_inbound_order(testcase):
    run("small", "test_inbound_order", testcase)


@pytest.mark.parametrize("testcase", with_issues(INBOUND_ORDER_LARGE_TESTS, INBOUND_ORDER_LARGE_ISSUES,
                                                 INBOUND_ORDER_SEEDS))
def test_inbound_order_large(testcase):
    run("large", "test_inbound_order", testcase)
