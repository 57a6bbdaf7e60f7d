# Odemira-RC unit layout constraints

set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# Split each boundary evenly between the units on its two sides, so that a path from a flop
# in one unit to a flop in the next fits one period. A unit with no flop of its own takes a
# smaller share at each side, given by the flow configuration.
set in_share 0.5
set out_share 0.5
if {[info exists ::env(ODR_IN_SHARE)]} {
  set in_share $::env(ODR_IN_SHARE)
}
if {[info exists ::env(ODR_OUT_SHARE)]} {
  set out_share $::env(ODR_OUT_SHARE)
}
set inputs [all_inputs -no_clocks]

# Launch and capture the port paths at the clock pin of one of the unit's own flops, because
# the flop on the other side of a port sits on the same clock tree. Time hold with 25 ps
# outside the unit, below the 32 ps clock-to-output time of the fastest flop at the fast corner.
set registers [all_registers -clock_pins]
set reference {}
if {[llength $registers]} {
  set reference [list -reference_pin [lindex $registers 0]]
}
set_input_delay -max [expr {$clk_period * $in_share}] -clock clk {*}$reference $inputs
set_output_delay -max [expr {$clk_period * $out_share}] -clock clk {*}$reference [all_outputs]
set_input_delay -min 25 -clock clk {*}$reference $inputs
set_output_delay -min 0 -clock clk {*}$reference [all_outputs]

# Drive every input from a small buffer and load every output with about four gate inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
