[tasks]
cpl_return
cpl_turn
cpl_rest
cpl_rest_rule
cpl_apart
wcb_reuse

[options]
cpl_return: mode cover
cpl_return: depth 32
cpl_turn: mode cover
cpl_turn: depth 32
cpl_rest: mode cover
cpl_rest: depth 32
cpl_rest_rule: mode prove
cpl_rest_rule: depth 2
cpl_apart: mode prove
cpl_apart: depth 2
wcb_reuse: mode cover
wcb_reuse: depth 24

[engines]
cpl_return: smtbmc yices
cpl_turn: smtbmc yices
cpl_rest: smtbmc yices
cpl_rest_rule: smtbmc yices
cpl_apart: smtbmc bitwuzla
wcb_reuse: smtbmc yices

[script]
cpl_return: read_slang --top odr_cpl_formal -G INVARIANTS=0 rtl/pkg/odr_pkg.sv rtl/if/odr_np_if.sv rtl/if/odr_npreq_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_cplin_if.sv rtl/if/odr_rd_if.sv rtl/if/odr_ctl_if.sv rtl/if/odr_err_if.sv rtl/if/odr_rdord_if.sv rtl/lib/odr_fifo.sv rtl/lib/odr_stamp_fifo.sv rtl/lib/odr_spram.sv -F rtl/cpl/cpl.f odr_fifo_inv.sv odr_cpl_inv.sv odr_cpl_fence_inv.sv odr_cpl_own.sv odr_cpl_formal.sv odr_cpl_return_cover.sv
cpl_return: prep -top odr_cpl_formal
cpl_return: select -assert-count 2 c:*c_read_return c:*c_write_end %u
cpl_return: chformal -cover -remove t:$check c:*c_read_return c:*c_write_end %u %d
cpl_turn: read_slang --top odr_cpl_formal -G INVARIANTS=0 rtl/pkg/odr_pkg.sv rtl/if/odr_np_if.sv rtl/if/odr_npreq_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_cplin_if.sv rtl/if/odr_rd_if.sv rtl/if/odr_ctl_if.sv rtl/if/odr_err_if.sv rtl/if/odr_rdord_if.sv rtl/lib/odr_fifo.sv rtl/lib/odr_stamp_fifo.sv rtl/lib/odr_spram.sv -F rtl/cpl/cpl.f odr_fifo_inv.sv odr_cpl_inv.sv odr_cpl_fence_inv.sv odr_cpl_own.sv odr_cpl_formal.sv odr_cpl_turn_env.sv
cpl_turn: prep -top odr_cpl_formal
cpl_turn: select -assert-count 1 c:*c_cpl_turn
cpl_turn: chformal -cover -remove t:$check c:*c_cpl_turn %d
cpl_rest: read_slang --top odr_cpl_formal -G INVARIANTS=0 rtl/pkg/odr_pkg.sv rtl/if/odr_np_if.sv rtl/if/odr_npreq_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_cplin_if.sv rtl/if/odr_rd_if.sv rtl/if/odr_ctl_if.sv rtl/if/odr_err_if.sv rtl/if/odr_rdord_if.sv rtl/lib/odr_fifo.sv rtl/lib/odr_stamp_fifo.sv rtl/lib/odr_spram.sv -F rtl/cpl/cpl.f odr_fifo_inv.sv odr_cpl_inv.sv odr_cpl_fence_inv.sv odr_cpl_own.sv odr_cpl_formal.sv odr_cpl_rest_env.sv
cpl_rest: prep -top odr_cpl_formal
cpl_rest: select -assert-count 4 c:*c_cpl_rest_*
cpl_rest: chformal -cover -remove t:$check c:*c_cpl_rest_* %d
cpl_rest_rule: read_slang --top odr_cpl_formal -G INVARIANTS=0 rtl/pkg/odr_pkg.sv rtl/if/odr_np_if.sv rtl/if/odr_npreq_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_cplin_if.sv rtl/if/odr_rd_if.sv rtl/if/odr_ctl_if.sv rtl/if/odr_err_if.sv rtl/if/odr_rdord_if.sv rtl/lib/odr_fifo.sv rtl/lib/odr_stamp_fifo.sv rtl/lib/odr_spram.sv -F rtl/cpl/cpl.f odr_fifo_inv.sv odr_cpl_inv.sv odr_cpl_fence_inv.sv odr_cpl_own.sv odr_cpl_formal.sv odr_cpl_rest_rule.sv
cpl_rest_rule: prep -top odr_cpl_formal
cpl_rest_rule: select -assert-count 3 c:*a_cpl_rest_cause c:*a_cpl_rest_contained c:*a_cpl_rest_release %u %u
cpl_rest_rule: chformal -assert -remove t:$check c:*a_cpl_rest_cause c:*a_cpl_rest_contained c:*a_cpl_rest_release %u %u %d
cpl_rest_rule: chformal -cover -remove
cpl_apart: read_slang --top odr_cpl_formal rtl/pkg/odr_pkg.sv rtl/if/odr_np_if.sv rtl/if/odr_npreq_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_cplin_if.sv rtl/if/odr_rd_if.sv rtl/if/odr_ctl_if.sv rtl/if/odr_err_if.sv rtl/if/odr_rdord_if.sv rtl/lib/odr_fifo.sv rtl/lib/odr_stamp_fifo.sv rtl/lib/odr_spram.sv -F rtl/cpl/cpl.f odr_fifo_inv.sv odr_cpl_inv.sv odr_cpl_fence_inv.sv odr_cpl_own.sv odr_cpl_formal.sv odr_cpl_return_cover.sv
cpl_apart: prep -top odr_cpl_formal
cpl_apart: select -assert-count 1 c:*a_return_apart
cpl_apart: select -assert-count 3 w:u_cpl.u_scan.scan2_elapsed_q w:u_cpl.u_fence.fence_wr_gap w:u_cpl.u_fence.fence_msi_gap
cpl_apart: cutpoint w:u_cpl.u_scan.scan2_elapsed_q w:u_cpl.u_fence.fence_wr_gap w:u_cpl.u_fence.fence_msi_gap
wcb_reuse: read_slang --top odr_wcb_formal -G INVARIANTS=0 rtl/pkg/odr_pkg.sv rtl/if/odr_wr_if.sv rtl/if/odr_line_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_ctl_if.sv rtl/lib/odr_fifo.sv -F rtl/wcb/wcb.f odr_fifo_inv.sv odr_wcb_track.sv odr_wcb_order.sv odr_wcb_inv.sv odr_wcb_progress.sv odr_wcb_lag.sv odr_wcb_formal.sv odr_wcb_reuse_cover.sv
wcb_reuse: prep -top odr_wcb_formal
wcb_reuse: select -assert-count 3 c:*c_open_three_free c:*c_open_two_free c:*c_open_last_free %u %u
wcb_reuse: chformal -cover -remove t:$check c:*c_open_three_free c:*c_open_two_free c:*c_open_last_free %u %u %d
opt_clean
cpl_return: memory_map c:*u_ram* %n
cpl_turn: memory_map c:*u_ram* %n
cpl_rest: memory_map c:*u_ram* %n
cpl_rest_rule: memory_map c:*u_ram* %n
cpl_apart: memory_map c:*u_ram* %n
opt -fast
splitcells
opt_clean
memory_map
opt -fast

[files]
rtl ../../rtl
odr_fifo_inv.sv
odr_cpl_inv.sv
odr_cpl_fence_inv.sv
odr_cpl_own.sv
odr_cpl_formal.sv
odr_cpl_return_cover.sv
odr_cpl_turn_env.sv
odr_cpl_rest_env.sv
odr_cpl_rest_rule.sv
odr_wcb_track.sv
odr_wcb_order.sv
odr_wcb_inv.sv
odr_wcb_progress.sv
odr_wcb_lag.sv
odr_wcb_formal.sv
odr_wcb_reuse_cover.sv
