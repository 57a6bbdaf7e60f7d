# Odemira-RC timing constraints

set clk_period 1876
set io_delay [expr {$clk_period * 0.3}]

create_clock -name clk -period $clk_period [get_ports clk]

# Give every port 30% of the period, leaving the rest to the block
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]

# Leave the reset out of pre-placement timing, because its fan-out tree is unbuffered
# until placement and is timed after clock-tree synthesis.
set_false_path -from [get_ports rst_n]
