# Pre-placement timing at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

puts "timing: worst negative slack"
report_worst_slack -max -digits 1
report_wns -digits 1
report_tns -digits 1

puts "timing: worst paths"
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1

puts "timing: endpoints"
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -format end -digits 1

puts "timing: cell count"
report_design_area
