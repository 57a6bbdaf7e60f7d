odr_rx.sv
