odr_cpl.sv
odr_rdret.sv
