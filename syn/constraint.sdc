# CLOCK
# Times are in ps, the unit of the ASAP7 cell libraries.
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# INPUTS
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.20 * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clock_period}] $data_inputs

# OUTPUTS
set_output_delay -clock clk -max [expr {0.20 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {0.05 * $clock_period}] [all_outputs]
