pkg/odr_pkg.sv
if/odr_tlp_if.sv
if/odr_fc_if.sv
if/odr_axi_if.sv
if/odr_apb_if.sv
if/odr_wr_if.sv
if/odr_line_if.sv
if/odr_seq_if.sv
lib/odr_fifo.sv
lib/odr_skid.sv
lib/odr_rr_arb.sv
lib/odr_dw_rotate.sv
lib/odr_credit.sv
lib/odr_spram.sv
-F mmio/mmio.f
-F wcb/wcb.f
-F tx/tx.f
-F rx/rx.f
-F regs/regs.f
top/odr_port.sv
top/odr_top.sv
