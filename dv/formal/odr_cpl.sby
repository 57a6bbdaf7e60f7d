[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang --top odr_cpl_formal odr_pkg.sv odr_np_if.sv odr_npreq_if.sv odr_seq_if.sv odr_cplin_if.sv odr_rd_if.sv odr_ctl_if.sv odr_err_if.sv odr_fifo.sv odr_spram.sv odr_cpl_pkg.sv odr_cpl_check.sv odr_cpl_rdout.sv odr_cpl_tags.sv odr_cpl_lists.sv odr_cpl_scan.sv odr_cpl.sv odr_fifo_inv.sv odr_cpl_inv.sv odr_cpl_own.sv odr_cpl_formal.sv
cover: read_slang --top odr_cpl_formal -G INVARIANTS=0 odr_pkg.sv odr_np_if.sv odr_npreq_if.sv odr_seq_if.sv odr_cplin_if.sv odr_rd_if.sv odr_ctl_if.sv odr_err_if.sv odr_fifo.sv odr_spram.sv odr_cpl_pkg.sv odr_cpl_check.sv odr_cpl_rdout.sv odr_cpl_tags.sv odr_cpl_lists.sv odr_cpl_scan.sv odr_cpl.sv odr_fifo_inv.sv odr_cpl_inv.sv odr_cpl_own.sv odr_cpl_formal.sv
bmc: read_slang --top odr_cpl_formal -G INVARIANTS=0 odr_pkg.sv odr_np_if.sv odr_npreq_if.sv odr_seq_if.sv odr_cplin_if.sv odr_rd_if.sv odr_ctl_if.sv odr_err_if.sv odr_fifo.sv odr_spram.sv odr_cpl_pkg.sv odr_cpl_check.sv odr_cpl_rdout.sv odr_cpl_tags.sv odr_cpl_lists.sv odr_cpl_scan.sv odr_cpl.sv odr_fifo_inv.sv odr_cpl_inv.sv odr_cpl_own.sv odr_cpl_formal.sv
prep -top odr_cpl_formal
memory_map c:*u_ram* %n
opt -fast
splitcells
opt_clean
memory_map
opt -fast

[files]
../../rtl/pkg/odr_pkg.sv
../../rtl/if/odr_np_if.sv
../../rtl/if/odr_npreq_if.sv
../../rtl/if/odr_seq_if.sv
../../rtl/if/odr_cplin_if.sv
../../rtl/if/odr_rd_if.sv
../../rtl/if/odr_ctl_if.sv
../../rtl/if/odr_err_if.sv
../../rtl/lib/odr_fifo.sv
../../rtl/lib/odr_spram.sv
../../rtl/cpl/odr_cpl_pkg.sv
../../rtl/cpl/odr_cpl_check.sv
../../rtl/cpl/odr_cpl_rdout.sv
../../rtl/cpl/odr_cpl_tags.sv
../../rtl/cpl/odr_cpl_lists.sv
../../rtl/cpl/odr_cpl_scan.sv
../../rtl/cpl/odr_cpl.sv
odr_fifo_inv.sv
odr_cpl_inv.sv
odr_cpl_own.sv
odr_cpl_formal.sv
