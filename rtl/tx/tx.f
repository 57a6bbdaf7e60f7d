odr_tx.sv
