# Inbound edge case test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Inbound edge cases on the small build
INBOUND_EDGE_TESTS = [
    "test_np_pairs_in_shared_beats",
    "test_msix_pairs_in_shared_beats",
    "test_rresp_error_completion",
    "test_np_release_across_link_down",
    "test_beat_outside_tlp",
    "test_dma_writes_outstanding",
    "test_dma_reads_outstanding",
]

INBOUND_EDGE_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(INBOUND_EDGE_TESTS, INBOUND_EDGE_ISSUES))
def test_inbound_edges(testcase):
    run("small", "test_inbound_edges", testcase)
