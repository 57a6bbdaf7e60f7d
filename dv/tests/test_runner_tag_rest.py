# Tag rest test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Rests of tag indices after a timeout or containment, on the small build
TAG_REST_TESTS = [
    "test_late_completion_after_timeout",
    "test_rest_keeps_tag_status_and_drain",
    "test_rest_ends_in_containment",
    "test_no_rest_after_containment",
    "test_rest_ends_before_free",
]

TAG_REST_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(TAG_REST_TESTS, TAG_REST_ISSUES))
def test_tag_rest(testcase):
    run("small", "test_tag_rest", testcase)
