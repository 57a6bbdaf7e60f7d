# Write-combining buffer test runner

import sys
from pathlib import Path

import pytest
from unit_bench import ROOT, UnitBench

HERE = Path(__file__).resolve().parent
SEED = 1
BUILDS = {
    "small": {"WCB_LINES": 8},
    "large": {"WCB_LINES": 32},
    "short_time": {"WCB_LINES": 8, "TIME_W": 10},
}
TESTS = [
    "test_merge_directed",
    "test_noncombinable_split",
    "test_hold_bound",
    "test_random_traffic",
    "test_desc_ahead",
    "test_ring_full",
    "test_barrier_order",
    "test_dead_lines",
    "test_bypass_throughput",
    "test_full_ring_throughput",
    "test_barrier_waits_done",
    "test_desc_more",
    "test_db_back_to_back",
    "test_db_clear_and_merge",
    "test_db_partial_between",
    "test_db_after_barrier",
    "test_db_stale_entry",
    "test_db_dead_line",
    "test_db_deadline_inherit",
    "test_db_random",
    "test_flush_open_line",
    "test_deadline_under_write",
    "test_equal_byte_at_deadline",
    "test_flush_at_supersede",
    "test_sent_lag",
    "test_contained_discard",
    "test_deadline_past_range",
]

# Tests that also run with a 10-bit cycle count, which wraps in 1,024 cycles, so that a hold past
# the range of the deadline compare takes a few hundred cycles instead of 65,536
SHORT_TIME_TESTS = ["test_deadline_past_range"]

SOURCES = [
    "rtl/pkg/odr_pkg.sv",
    "rtl/if/odr_wr_if.sv",
    "rtl/if/odr_line_if.sv",
    "rtl/if/odr_seq_if.sv",
    "rtl/if/odr_ctl_if.sv",
    "rtl/lib/odr_fifo.sv",
    "rtl/lib/odr_skid.sv",
    "rtl/lib/odr_spram.sv",
    "rtl/lib/odr_credit.sv",
    "rtl/wcb/odr_wcb_store.sv",
    "rtl/wcb/odr_wcb_data.sv",
    "rtl/wcb/odr_wcb_barrier.sv",
    "rtl/wcb/odr_wcb_deadline.sv",
    "rtl/wcb/odr_wcb_doorbell.sv",
    "rtl/wcb/odr_wcb_beat.sv",
    "rtl/wcb/odr_wcb_supersede.sv",
    "rtl/wcb/odr_wcb_commit.sv",
    "rtl/wcb/odr_wcb_lines.sv",
    "rtl/wcb/odr_wcb_desc.sv",
    "rtl/wcb/odr_wcb.sv",
    "dv/checkers/odr_lib_checkers.sv",
    "dv/checkers/odr_wcb_checker.sv",
    "dv/checkers/odr_wcb_store_checker.sv",
    "dv/unit/wcb/tb_wcb.sv",
]

BENCH = UnitBench("wcb", "tb_wcb", "test_wcb", [ROOT / source for source in SOURCES], "wcb_unit", [HERE])


def run(config, testcase):
    BENCH.run(testcase, testcase, SEED, config, BUILDS[config])


# Known design faults, kept in the suite as expected failures
ISSUES = {}


def cases():
    for testcase in TESTS:
        for config in BUILDS:
            if config == "short_time" and testcase not in SHORT_TIME_TESTS:
                continue
            reason = ISSUES.get(testcase)
            marks = [pytest.mark.xfail(strict=False, reason=reason)] if reason else []
            yield pytest.param(config, testcase, marks=marks, id=f"{testcase}-{config}")


@pytest.mark.parametrize("config,testcase", list(cases()))
def test_wcb(config, testcase):
    run(config, testcase)


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-v", *sys.argv[1:]]))
