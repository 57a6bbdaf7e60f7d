odr_tx_pkg.sv
odr_tx_scan.sv
odr_tx_plan.sv
odr_tx_preq.sv
odr_tx_form.sv
odr_tx_npq.sv
odr_tx_cplq.sv
odr_tx_stall.sv
odr_tx_out.sv
odr_tx.sv
