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

@pytest.mark.parametrize("testcase", with_issues(RELEASE_TESTS, {}))
def test_release(testcase):
    run("small", "test_release", testcase)


@pytest.mark.parametrize("testcase", with_issues(RELEASE_LARGE_TESTS, {}))
def test_release_large(testcase):
    run("large", "test_release", testcase)
