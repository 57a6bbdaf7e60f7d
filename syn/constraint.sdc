# Odemira-RC timing constraints

set clk_period 1876
set io_delay [expr {$clk_period * 0.3}]

create_clock -name clk -period $clk_period [get_ports clk]

# Give every port 30% of the period, leaving the rest to the block
set inputs [all_inputs -no_clocks]
set_input_delay -max $io_delay -clock clk $inputs
set_output_delay -max $io_delay -clock clk [all_outputs]

# Time hold from the clock edge itself, with a small buffer on every input and about four
# gate inputs on every output
set_input_delay -min 0 -clock clk $inputs
set_output_delay -min 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]

# Leave the reset out of pre-placement timing, because its fan-out tree is unbuffered
# until placement
set_false_path -from [get_ports rst_n]
