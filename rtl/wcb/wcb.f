odr_wcb.sv
