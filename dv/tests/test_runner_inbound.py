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

# Failing cases, kept in the run and marked
INBOUND_ISSUES = {}

INBOUND_LARGE_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(INBOUND_TESTS, INBOUND_ISSUES))
def test_inbound(testcase):
    run("small", "test_inbound", testcase)


@pytest.mark.parametrize("testcase", with_issues(INBOUND_LARGE_TESTS, INBOUND_LARGE_ISSUES))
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
