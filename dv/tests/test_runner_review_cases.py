# Design review case runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_runner import known_target_miss, run, with_issues  # noqa: E402

# Cases of the design review rows on short CplDs, the read return and release, on both builds
REVIEW_TESTS = [
    "test_cut_copy_after_end",
    "test_cut_copy_in_shared_beat",
    "test_cut_cpld_fails_check",
    "test_trigger_set_at_cut_end",
    "test_trigger_cleared_at_cut_end",
    "test_single_beats_beside_cplds",
    "test_segments_beside_short_cplds",
    "test_segments_beside_32_byte_cplds",
    "test_read_at_release",
]

# The marks expect only the R rate to fail. The data, responses, order and error counts of the same runs are still
# checked, and the figures are the same on both builds.
REVIEW_ISSUES = {
    "test_single_beats_beside_cplds": known_target_miss(
        "16 released one-beat reads on 16 IDs return in 27 cycles against 16 while the CplDs of eight 256-byte reads "
        "arrive at line rate, with 11 empty R cycles between the reads"),
    "test_segments_beside_short_cplds": known_target_miss(
        "eight released 256-byte segments (64 R beats) return in 87 cycles against 64 while the 32-byte CplDs of 48 "
        "4-byte reads of the same port arrive at line rate, with 23 empty R cycles in runs of 4 at 5 of the 7 segment "
        "boundaries, a run of 3 at one more and none inside a segment"),
    "test_segments_beside_32_byte_cplds": known_target_miss(
        "eight released 256-byte segments of 8 IDs return in 83 cycles against 64 while 32-byte CplDs arrive at line "
        "rate, with 19 empty R cycles in runs of 4 at 4 of the 7 segment boundaries, a run of 3 at "
        "one more and none inside a segment"),
}

REVIEW_LARGE_ISSUES = REVIEW_ISSUES


@pytest.mark.parametrize("testcase", with_issues(REVIEW_TESTS, REVIEW_ISSUES))
def test_review_cases(testcase):
    run("small", "test_review_cases", testcase)


@pytest.mark.parametrize("testcase", with_issues(REVIEW_TESTS, REVIEW_LARGE_ISSUES))
def test_review_cases_large(testcase):
    run("large", "test_review_cases", testcase)
