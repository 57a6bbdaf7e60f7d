# Pre-placement timing at the slow corner

# Load the design, or for a top with port black boxes, link each port to its model
if {[info exists ::env(ODR_PORT_MODEL)]} {
  puts "timing: linking the ports to $::env(ODR_PORT_MODEL)"
  foreach lib [concat $::env(WC_LIB_FILES) $::env(ODR_PORT_MODEL)] {
    read_liberty $lib
  }
  read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
} else {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 1_2_yosys.v 1_2_yosys.sdc
  puts "timing: design area"
  report_design_area
}

puts "timing: worst negative slack"
report_worst_slack -max -digits 1
report_wns -digits 1
report_tns -digits 1

puts "timing: worst paths"
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1

puts "timing: endpoints"
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -format end -digits 1

# Write the port model for the large build's top
if {[info exists ::env(ODR_MODEL_OUT)]} {
  puts "timing: writing the port model $::env(ODR_MODEL_OUT)"
  write_timing_model -scene WC -cell_name $::env(DESIGN_NAME) $::env(ODR_MODEL_OUT)
}

puts "timing: done"
