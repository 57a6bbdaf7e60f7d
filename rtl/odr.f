pkg/odr_pkg.sv
if/odr_tlp_if.sv
if/odr_fc_if.sv
if/odr_axi_if.sv
if/odr_apb_if.sv
if/odr_wr_if.sv
if/odr_line_if.sv
if/odr_seq_if.sv
if/odr_np_if.sv
if/odr_npreq_if.sv
if/odr_rdord_if.sv
if/odr_rd_if.sv
if/odr_cplin_if.sv
if/odr_msi_if.sv
if/odr_ctl_if.sv
if/odr_err_if.sv
lib/odr_fifo.sv
lib/odr_stamp_fifo.sv
lib/odr_skid.sv
lib/odr_rr_arb.sv
lib/odr_dw_rotate.sv
lib/odr_credit.sv
lib/odr_spram.sv
lib/odr_tick.sv
-F mmio/mmio.f
-F wcb/wcb.f
-F tx/tx.f
-F rx/rx.f
-F cpl/cpl.f
-F contain/contain.f
-F regs/regs.f
top/odr_port.sv
top/odr_top.sv
