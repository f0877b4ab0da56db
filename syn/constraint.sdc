# CLOCK
# Times are in ps, the unit of the ASAP7 cell libraries.
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# INPUTS
# The input delays are taken from a virtual copy of the clock that carries the
# clock tree delay of the launching flops outside the unit, because a unit laid
# out alone otherwise sees its inputs change at the ideal edge while its own
# flops are clocked through their tree, and every input-fed flop then needs a
# hold buffer. The 22 ps lies below the smallest insertion delay measured in
# any unit, 22.8 ps at BC in gq_reset_sync (report_clock_latency on the layout
# of make pnr PNR_UNIT=gq_reset_sync). It is source latency because network
# latency on a virtual clock is dropped after clock tree synthesis, and it
# adds to the maximum input delay as well, which only tightens setup.
set input_clock_latency 22
create_clock -name clk_launch -period $clock_period
set_clock_latency -source $input_clock_latency [get_clocks clk_launch]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_launch -max [expr {0.20 * $clock_period}] $data_inputs
set_input_delay -clock clk_launch -min [expr {0.05 * $clock_period}] $data_inputs

# OUTPUTS
# The outputs stay on the real clock with no latency, so their setup is not
# relaxed by the capturing tree outside. The minimum delay is the receiver's
# hold budget, so every output must hold its data 5 % of the period past the
# edge, which is what the input side assumes of the driver.
set_output_delay -clock clk -max [expr {0.20 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.05 * $clock_period}] [all_outputs]
