odr_cpl_pkg.sv
odr_cpl_check.sv
odr_cpl_rdout.sv
odr_cpl.sv
odr_rdret.sv
