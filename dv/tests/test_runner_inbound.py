# Inbound test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

INBOUND_TESTS = [
    "test_alignment_and_byte_enables",
    "test_lengths",
    "test_start_positions",
    "test_digest_poisoned_zero_length",
    "test_malformed",
    "test_malformed_nonposted",
    "test_single_beat_length_mismatch",
    "test_nonposted_and_completions",
    "test_both_ports_backpressure",
    "test_posted_backpressure",
    "test_reset_under_traffic",
    "test_random_mix",
    "test_posted_random",
    "test_poisoned_error_status",
    "test_malformed_error_status",
    "test_malformed_nonposted_error_status",
    "test_posted_random_error_status",
    "test_inbound_throughput",
    "test_inbound_throughput_dw0",
    "test_inbound_throughput_dw4",
]

INBOUND_LARGE_TESTS = [
    "test_posted_backpressure",
    "test_posted_random",
    "test_both_ports_backpressure",
    "test_random_mix",
    "test_inbound_throughput",
]

DMA_READS = "DMA reads not built: inbound MRd issues no AXI read and no CplD"
ERROR_REPORTING = "error reporting not built: ERR_STATUS bits stay clear"

# Failing cases of the design, kept in the run and marked
INBOUND_ISSUES = {
    "test_nonposted_and_completions": DMA_READS + ", UR completions missing",
    "test_both_ports_backpressure": DMA_READS,
    "test_random_mix": DMA_READS,
    "test_poisoned_error_status": ERROR_REPORTING + " (bit 8 for poisoned MWr)",
    "test_malformed_error_status": ERROR_REPORTING + " (bit 0 for malformed TLPs)",
    "test_malformed_nonposted_error_status":
        ERROR_REPORTING + " (bit 0 for wrong-Fmt NP requests, bit 12 for unsupported ones)",
    "test_posted_random_error_status":
        ERROR_REPORTING + " (bits 0, 1, 2, 3, 7, 8 and 15 for malformed TLPs, messages, "
        "stray completions and poisoned MWr)",
}


def cases(names):
    return with_issues(names, INBOUND_ISSUES)


@pytest.mark.parametrize("testcase", cases(INBOUND_TESTS))
def test_inbound(testcase):
    run("small", "test_inbound", testcase)


@pytest.mark.parametrize("testcase", cases(INBOUND_LARGE_TESTS))
def test_inbound_large(testcase):
    run("large", "test_inbound", testcase)


# Inbound DMA read, completion and MSI-X tests on the small build
DMA_READ_TESTS = [
    "test_dma_read_shapes",
    "test_dma_read_unsupported",
    "test_np_release_credits",
    "test_msix_fence",
    "test_msix_holds_read_data",
    "test_upstream_order",
    "test_completion_buffer_overflow",
    "test_held_write_then_dma_read",
]

DMA_READ_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(DMA_READ_TESTS, DMA_READ_ISSUES))
def test_dma_reads(testcase):
    run("small", "test_dma_reads", testcase)
