# Containment release test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Release sequence and its meeting with a trigger, and link drops on a busy transmit stream, on the small build
RELEASE_TESTS = [
    "test_release_register_rules",
    "test_trigger_around_release",
    "test_tag_order_after_release",
    "test_link_down_around_release",
    "test_link_blip_sweep_posted",
    "test_link_blip_sweep_nonposted",
    "test_link_blip_random",
]

# Link drops on the last port of the large build, and on a random port in the random test
RELEASE_LARGE_TESTS = [
    "test_link_blip_sweep_posted",
    "test_link_blip_sweep_nonposted",
    "test_link_blip_random",
]

# A TLP granted before a one-cycle fall of link_up reaches the partner whole in the new link period
ONE_CYCLE_DROP = (
    "after link_up is low for one cycle, the beat taken in the cycle in which it is high again carries no "
    "tx_nullify. An MRd held at tx_ready across the fall, or the last beat of an MWr begun before it, so reaches the "
    "partner whole in the new link period, for example an MRd first offered 3 cycles before the fall and taken in "
    "the cycle of the rise. The partner counts it against the credits of the new period, which the block never "
    "charged for it, so the block can later send one TLP more than the partner has room for. No such beat was seen "
    "after falls of 2 or 3 cycles. The containment bound lets the beat through until the fourth cycle, while the "
    "flow-control rules give a TLP granted before the fall no credits in the next period")

RELEASE_ISSUES = {
    "test_link_blip_sweep_nonposted": ONE_CYCLE_DROP,
    "test_link_blip_random-seed20240607": ONE_CYCLE_DROP,
    "test_link_blip_random-seed11": ONE_CYCLE_DROP,
}

RELEASE_LARGE_ISSUES = {
    "test_link_blip_sweep_posted": ONE_CYCLE_DROP,
    "test_link_blip_sweep_nonposted": ONE_CYCLE_DROP,
    "test_link_blip_random-seed20240607": ONE_CYCLE_DROP,
}


@pytest.mark.parametrize("testcase", with_issues(RELEASE_TESTS, RELEASE_ISSUES))
def test_release(testcase):
    run("small", "test_release", testcase)


@pytest.mark.parametrize("testcase", with_issues(RELEASE_LARGE_TESTS, RELEASE_LARGE_ISSUES))
def test_release_large(testcase):
    run("large", "test_release", testcase)
