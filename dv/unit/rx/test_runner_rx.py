# Inbound path test runner

import sys
from pathlib import Path

import pytest
from unit_bench import ROOT, UnitBench

HERE = Path(__file__).resolve().parent

TESTS = [
    "test_cut_write_then_start",
    "test_cut_write_behind_held_beats",
    "test_cut_at_dw4_start",
    "test_cut_completion_judged_with_zero_data",
    "test_shared_beat_cpld_then_cpld",
    "test_shared_beat_mwr_then_mwr",
    "test_shared_beat_mwr_then_cpld",
    "test_shared_beat_cpld_then_mwr",
    "test_short_cpld_lanes",
    "test_np_full_same_beat_dw0_write",
    "test_np_full_same_beat_dw4_write",
    "test_np_full_next_beat_dw0",
    "test_np_full_next_beat_dw4",
    "test_np_held_over_link_blip",
    "test_np_release_waits_for_discard",
    "test_np_in_receive_register_over_link_blip",
    "test_np_in_receive_register_over_two_cycle_link_down",
    "test_np_malformed_in_receive_register_over_link_blip",
    "test_np_malformed_taken_in_link_blip",
    "test_np_offered_while_link_down",
    "test_np_held_at_ready_over_link_down",
    "test_zero_length_read_after_long_reads",
]
FENCE_TESTS = [
    "test_msi_fence_stays_passed",
    "test_msi_fence_after_flush",
    "test_read_write_fence_stays_passed",
    "test_read_msi_fence_stays_passed",
    "test_read_fence_after_flush",
]

SOURCES = [
    "rtl/pkg/odr_pkg.sv",
    "rtl/if/odr_axi_if.sv",
    "rtl/if/odr_tlp_if.sv",
    "rtl/if/odr_cplin_if.sv",
    "rtl/if/odr_msi_if.sv",
    "rtl/if/odr_ctl_if.sv",
    "rtl/if/odr_err_if.sv",
    "rtl/lib/odr_fifo.sv",
    "rtl/lib/odr_skid.sv",
    "rtl/lib/odr_spram.sv",
    "rtl/lib/odr_dw_rotate.sv",
]

BENCH_SOURCES = [
    "dv/checkers/odr_lib_checkers.sv",
    "dv/checkers/odr_rx_checker.sv",
    "dv/unit/rx/tb_rx.sv",
]

def sources(bench_sources):
    """Give the shared sources, the inbound path in the order of its file list, then the bench."""
    rx = ROOT / "rtl" / "rx"
    files = [ROOT / source for source in SOURCES]
    files += [rx / name for name in (rx / "rx.f").read_text().split()]
    return files + [ROOT / source for source in bench_sources]


PATH = [HERE, ROOT / "dv" / "tb", ROOT / "dv" / "model"]
BENCH = UnitBench("rx", "tb_rx", "test_rx", sources(BENCH_SOURCES), "rx_unit", PATH)
FENCE_BENCH = UnitBench("rx fence", "tb_rx_fence", "test_rx_fence",
                        sources(BENCH_SOURCES[:-1] + ["dv/unit/rx/tb_rx_fence.sv"]),
                        "rx_fence_unit", PATH)


def run(testcase, seed=1):
    BENCH.run(testcase, f"{testcase}_seed{seed}", seed)


@pytest.mark.parametrize("testcase", TESTS)
def test_rx(testcase):
    run(testcase)


@pytest.mark.parametrize("testcase", FENCE_TESTS)
def test_rx_fence(testcase):
    FENCE_BENCH.run(testcase, f"{testcase}_seed1", 1)


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-v", *sys.argv[1:]]))
