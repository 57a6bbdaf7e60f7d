# Odemira-RC unit layout constraints

set clk_period 1876
set io_delay [expr {$clk_period * 0.3}]

create_clock -name clk -period $clk_period [get_ports clk]

# Give every port 30% of the period, the reset included
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]
