# Odemira-RC unit layout constraints

set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# Split each boundary evenly between the units on its two sides, so that a path from a flop
# in one unit to a flop in the next fits one period
set io_delay [expr {$clk_period * 0.5}]
set inputs [all_inputs -no_clocks]

# Launch and capture the port paths at the clock pin of one of the unit's own flops, because
# the flop on the other side of a port sits on the same clock tree. Time hold with 25 ps
# outside the unit, below the 32 ps clock-to-output time of the fastest flop at the fast corner.
set registers [all_registers -clock_pins]
set reference {}
if {[llength $registers]} {
  set reference [list -reference_pin [lindex $registers 0]]
}
set_input_delay -max $io_delay -clock clk {*}$reference $inputs
set_output_delay -max $io_delay -clock clk {*}$reference [all_outputs]
set_input_delay -min 25 -clock clk {*}$reference $inputs
set_output_delay -min 0 -clock clk {*}$reference [all_outputs]

# Give a unit port that is one of the block's own ports the block's 30% of the period outside,
# because the boundary it crosses is the block's
if {[info exists ::env(ODR_BLOCK_PORTS)] && $::env(ODR_BLOCK_PORTS) ne ""} {
  set block_delay [expr {$clk_period * 0.3}]
  set block_ports [get_ports $::env(ODR_BLOCK_PORTS)]
  if {![llength $block_ports]} {
    error "pnr.sdc: no port matches $::env(ODR_BLOCK_PORTS)"
  }
  foreach port $block_ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max $block_delay -clock clk {*}$reference $port
    } else {
      set_output_delay -max $block_delay -clock clk {*}$reference $port
    }
  }
}

# Give a path from an input straight to an output half the period of its own, because the
# two boundaries it crosses leave it none
set_max_delay -from $inputs -to [all_outputs] [expr {$clk_period * 1.5}]

# Drive every input from a small buffer and load every output with about four gate inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
