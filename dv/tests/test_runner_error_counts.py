# Error count and log test runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import run, with_issues  # noqa: E402

# Error counting and logging at the top level, on the small build
ERROR_COUNT_TESTS = [
    "test_shared_beat_same_code",
    "test_axi_errors_one_cycle",
    "test_completion_error_before_software_trigger",
    "test_completion_error_before_fatal_message",
    "test_check_error_before_software_trigger",
    "test_check_error_log_order",
    "test_check_error_report_delay",
    "test_split_completion_at_software_trigger",
    "test_release_after_trigger_on_long_completion",
    "test_drained_after_long_completion_judged",
    "test_link_down_mid_completion",
    "test_software_trigger_visibility",
    "test_triggers_while_contained",
    "test_tlp_errors_while_contained",
    "test_link_down_counting",
    "test_class_changes_nothing",
    "test_stall_limit_zero",
    "test_completion_timeout_zero",
    "test_error_backlog",
    "test_error_backlog_alternating",
    "test_poisoned_completion_and_write",
]

ERROR_COUNT_ISSUES = {}


@pytest.mark.parametrize("testcase", with_issues(ERROR_COUNT_TESTS, ERROR_COUNT_ISSUES))
def test_error_counts(testcase):
    run("small", "test_error_counts", testcase)
