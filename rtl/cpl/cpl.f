odr_cpl_pkg.sv
odr_cpl_free.sv
odr_cpl_intake.sv
odr_cpl_lookup.sv
odr_cpl_check.sv
odr_cpl_fence.sv
odr_cpl_rdout.sv
odr_cpl_tags.sv
odr_cpl_lists.sv
odr_cpl_select.sv
odr_cpl_scan.sv
odr_cpl_hold.sv
odr_cpl_wdone.sv
odr_cpl_report.sv
odr_cpl.sv
odr_rdret.sv
