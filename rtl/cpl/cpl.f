odr_cpl_pkg.sv
odr_cpl_check.sv
odr_cpl_rdout.sv
odr_cpl_tags.sv
odr_cpl_lists.sv
odr_cpl_scan.sv
odr_cpl.sv
odr_rdret.sv
