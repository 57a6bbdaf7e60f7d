# Completion tracker test runner

import sys
from pathlib import Path

import pytest
from unit_bench import ROOT, UnitBench

HERE = Path(__file__).resolve().parent

# Random tests run once per seed, and each seed is part of the test name
SEEDS = [1, 2, 3]
TESTS = [
    "test_single_reads",
    "test_narrow_reads",
    "test_config",
    "test_unexpected",
    "test_status",
    "test_header_lookup",
    "test_error_all_ones",
    "test_fence",
    "test_fence_stays_passed",
    "test_timeout",
    "test_timeout_sweep",
    "test_timeout_cycle_sweep",
    "test_tag_exhaustion",
    "test_contain_latency",
    "test_contain_release",
    "test_idle_waits_for_late_completion",
    "test_read_rate",
    "test_read_rate_long_behind_short",
    "test_list_turns",
    "test_cfg_write_meets_read_return",
    "test_read_behind_last_word",
    "test_duplicate_final",
    "test_poisoned_write_ends",
    "test_poisoned_read_waits",
    "test_unsent_request_advances",
    "test_status_copy_held",
    "test_forward_reached",
    "test_rest_after_timeout",
    "test_rest_ends_first",
    "test_rest_contain",
    "test_rest_join_order",
    "test_cut_final",
    "test_cut_nonfinal",
    "test_cut_one_beat",
    "test_exact_lanes",
]
RANDOM_TESTS = ["test_random_reads", "test_read_rate_during_writes"]

SOURCES = [
    "rtl/pkg/odr_pkg.sv",
    "rtl/if/odr_axi_if.sv",
    "rtl/if/odr_np_if.sv",
    "rtl/if/odr_npreq_if.sv",
    "rtl/if/odr_cplin_if.sv",
    "rtl/if/odr_rd_if.sv",
    "rtl/if/odr_rdord_if.sv",
    "rtl/if/odr_seq_if.sv",
    "rtl/if/odr_ctl_if.sv",
    "rtl/if/odr_err_if.sv",
    "rtl/lib/odr_fifo.sv",
    "rtl/lib/odr_stamp_fifo.sv",
    "rtl/lib/odr_skid.sv",
    "rtl/lib/odr_rr_arb.sv",
    "rtl/lib/odr_spram.sv",
    "rtl/cpl/odr_cpl_pkg.sv",
    "rtl/cpl/odr_cpl_free.sv",
    "rtl/cpl/odr_cpl_intake.sv",
    "rtl/cpl/odr_cpl_lookup.sv",
    "rtl/cpl/odr_cpl_check.sv",
    "rtl/cpl/odr_cpl_fence.sv",
    "rtl/cpl/odr_cpl_rdout.sv",
    "rtl/cpl/odr_cpl_tags.sv",
    "rtl/cpl/odr_cpl_lists.sv",
    "rtl/cpl/odr_cpl_select.sv",
    "rtl/cpl/odr_cpl_scan.sv",
    "rtl/cpl/odr_cpl_hold.sv",
    "rtl/cpl/odr_cpl_wdone.sv",
    "rtl/cpl/odr_cpl_report.sv",
    "rtl/cpl/odr_cpl.sv",
    "rtl/cpl/odr_rdret.sv",
    "dv/checkers/odr_lib_checkers.sv",
    "dv/checkers/odr_cpl_checker.sv",
    "dv/checkers/odr_cpl_lists_checker.sv",
    "dv/checkers/odr_rdret_checker.sv",
    "dv/unit/cpl/tb_cpl.sv",
]

BENCH = UnitBench("cpl", "tb_cpl", "test_cpl", [ROOT / source for source in SOURCES], "cpl_unit", [HERE])


def run(testcase, seed=1):
    BENCH.run(testcase, f"{testcase}_seed{seed}", seed, env={"CPL_SEED": str(seed)})


@pytest.mark.parametrize("testcase", TESTS)
def test_cpl(testcase):
    run(testcase)


@pytest.mark.parametrize("seed", SEEDS, ids=[f"seed{seed}" for seed in SEEDS])
@pytest.mark.parametrize("testcase", RANDOM_TESTS)
def test_cpl_random(testcase, seed):
    run(testcase, seed)


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-v", *sys.argv[1:]]))
