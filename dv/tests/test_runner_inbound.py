# Inbound test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import known_issue, run  # noqa: E402

INBOUND_TESTS = [
    "test_alignment_and_byte_enables",
    "test_lengths",
    "test_start_positions",
    "test_digest_poisoned_zero_length",
    "test_malformed",
    "test_nonposted_and_completions",
    "test_both_ports_backpressure",
    "test_reset_under_traffic",
    "test_random_mix",
    "test_inbound_throughput",
]

INBOUND_LARGE_TESTS = [
    "test_both_ports_backpressure",
    "test_random_mix",
]

# Failing cases of the design, kept in the run and marked
INBOUND_ISSUES = {
    ("small", "test_malformed"):
        "MWr with an extra or missing DW is written to AXI, ERR_STATUS bit 0 stays clear",
    ("small", "test_digest_poisoned_zero_length"):
        "poisoned MWr is dropped but ERR_STATUS bit 8 stays clear",
    ("small", "test_nonposted_and_completions"):
        "inbound MRd issues no AXI read and no CplD, UR completions missing",
    ("small", "test_both_ports_backpressure"):
        "inbound MRd issues no AXI read and no CplD",
    ("small", "test_random_mix"):
        "inbound MRd issues no AXI read and no CplD, ERR_STATUS bits 7 and 8 stay clear",
    ("large", "test_both_ports_backpressure"):
        "inbound MRd issues no AXI read and no CplD",
    ("large", "test_random_mix"):
        "inbound MRd issues no AXI read and no CplD, ERR_STATUS bits 7 and 8 stay clear",
}


def cases(names, config):
    marked = []
    for name in names:
        reason = INBOUND_ISSUES.get((config, name))
        marked.append(pytest.param(name, marks=known_issue(reason)) if reason else name)
    return marked


@pytest.mark.parametrize("testcase", cases(INBOUND_TESTS, "small"))
def test_inbound(testcase):
    run("small", "test_inbound", testcase)


@pytest.mark.parametrize("testcase", cases(INBOUND_LARGE_TESTS, "large"))
def test_inbound_large(testcase):
    run("large", "test_inbound", testcase)
