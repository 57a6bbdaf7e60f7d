odr_tx_pkg.sv
odr_tx_scan.sv
odr_tx_plan.sv
odr_tx_pgate.sv
odr_tx_sel.sv
odr_tx_form.sv
odr_tx.sv
