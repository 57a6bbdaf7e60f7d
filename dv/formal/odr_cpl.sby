[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top odr_cpl_formal rtl/pkg/odr_pkg.sv rtl/if/odr_np_if.sv rtl/if/odr_npreq_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_cplin_if.sv rtl/if/odr_rd_if.sv rtl/if/odr_ctl_if.sv rtl/if/odr_err_if.sv rtl/if/odr_rdord_if.sv rtl/lib/odr_fifo.sv rtl/lib/odr_stamp_fifo.sv rtl/lib/odr_spram.sv -F rtl/cpl/cpl.f odr_fifo_inv.sv odr_cpl_inv.sv odr_cpl_fence_inv.sv odr_cpl_own.sv odr_cpl_formal.sv
cover: read_slang --top odr_cpl_formal -G INVARIANTS=0 rtl/pkg/odr_pkg.sv rtl/if/odr_np_if.sv rtl/if/odr_npreq_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_cplin_if.sv rtl/if/odr_rd_if.sv rtl/if/odr_ctl_if.sv rtl/if/odr_err_if.sv rtl/if/odr_rdord_if.sv rtl/lib/odr_fifo.sv rtl/lib/odr_stamp_fifo.sv rtl/lib/odr_spram.sv -F rtl/cpl/cpl.f odr_fifo_inv.sv odr_cpl_inv.sv odr_cpl_fence_inv.sv odr_cpl_own.sv odr_cpl_formal.sv
prep -top odr_cpl_formal
cover: select -assert-count 5 c:*c_cpl_turn c:*c_cpl_rest_* %u
cover: chformal -cover -remove c:*c_cpl_turn c:*c_cpl_rest_* %u
prove: select -assert-count 3 w:u_cpl.u_scan.scan2_elapsed_q w:u_cpl.u_fence.fence_wr_gap w:u_cpl.u_fence.fence_msi_gap
prove: cutpoint w:u_cpl.u_scan.scan2_elapsed_q w:u_cpl.u_fence.fence_wr_gap w:u_cpl.u_fence.fence_msi_gap
opt_clean
memory_map c:*u_ram* %n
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
