# Long wait test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Fences, posted line drains, a line deadline and configuration write responses across long waits, on the small build
LONG_WAIT_TESTS = [
    "test_msix_after_fence_wrap",
    "test_read_data_after_fence_wrap",
    "test_dma_read_after_fence_wrap",
    "test_msix_queue_after_fence_wrap",
    "test_queued_reads_after_fence_wrap",
    "test_np_request_after_posted_wrap",
    "test_np_queue_full_after_posted_wrap",
    "test_completion_after_posted_wrap",
    "test_line_held_past_deadline",
    "test_config_write_beside_read_stream",
    "test_config_writes_in_completion_order",
]

LONG_WAIT_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(LONG_WAIT_TESTS, LONG_WAIT_ISSUES))
def test_long_waits(testcase):
    run("small", "test_long_waits", testcase)
