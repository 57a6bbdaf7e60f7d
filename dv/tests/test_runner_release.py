# Containment release test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Release sequence and its meeting with a trigger, on the small build
RELEASE_TESTS = [
    "test_release_register_rules",
    "test_trigger_around_release",
    "test_tag_order_after_release",
    "test_link_down_around_release",
]

RELEASE_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(RELEASE_TESTS, RELEASE_ISSUES))
def test_release(testcase):
    run("small", "test_release", testcase)
