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

ERROR_COUNT_ISSUES = {
    "test_shared_beat_same_code": "an MWr one DW longer than its length field, ending in DW1 of the beat in which a "
                                  "4 KB-crossing MWr starts at DW4, and that MWr raise two malformed errors, but "
                                  "ERR_COUNT0 counts 1, with and without containment",
    "test_axi_errors_one_cycle": "a BRESP SLVERR and an RRESP SLVERR in one cycle on the DMA master of port 0 count 1 "
                                 "in ERR_COUNT4, with and without containment",
    "test_completion_error_before_software_trigger": "an unexpected or poisoned completion ending 1 to 4 cycles, or a "
                                                     "UR, CA or CRS completion ending 1 to 3 cycles, before the access "
                                                     "phase of a TRIGGER write sets no status bit, is not counted and "
                                                     "is not logged",
    "test_completion_error_before_fatal_message": "an unexpected or poisoned completion ending 1 to 4 cycles, or a UR, "
                                                  "CA or CRS completion ending 1 to 3 cycles, before the last beat of "
                                                  "an ERR_FATAL message sets no status bit, is not counted and is not "
                                                  "logged",
    "test_tlp_errors_while_contained": "an ERR_FATAL message and a 4 KB-crossing MWr received while the port is "
                                       "contained by a software trigger set no status bit and are not counted, where "
                                       "a further trigger while contained is counted and only completions are "
                                       "dropped without a report",
}


@pytest.mark.parametrize("testcase", with_issues(ERROR_COUNT_TESTS, ERROR_COUNT_ISSUES))
def test_error_counts(testcase):
    run("small", "test_error_counts", testcase)
