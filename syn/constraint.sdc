# CLOCK
# Times are in ps, the unit of the ASAP7 cell libraries.
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# INPUTS
# The input delays are taken from a virtual copy of the clock that carries the
# clock tree delay of the launching flops outside the unit, but for setup only.
# The late latency of 22 ps lies below the smallest insertion delay measured in
# any unit, 22.8 ps at BC in gq_reset_sync (report_clock_latency on the layout
# of make pnr PNR_UNIT=gq_reset_sync), and only tightens setup. It is source
# latency because network latency on a virtual clock is dropped after clock
# tree synthesis. The early latency is 0, so for hold an input may change
# 150 ps after the ideal edge, which is exactly what an output below promises.
set input_clock_latency 22
create_clock -name clk_launch -period $clock_period
set_clock_latency -source -early 0 [get_clocks clk_launch]
set_clock_latency -source -late $input_clock_latency [get_clocks clk_launch]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_launch -max [expr {0.20 * $clock_period}] $data_inputs
set_input_delay -clock clk_launch -min [expr {0.05 * $clock_period}] $data_inputs

# OUTPUTS
# The outputs stay on the real clock with no latency, so their setup is not
# relaxed by the capturing tree outside. The minimum delay is the receiver's
# hold budget, so every output must hold its data 5 % of the period past the
# ideal edge, and the hold budget closes at the edge between two units.
set_output_delay -clock clk -max [expr {0.20 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.05 * $clock_period}] [all_outputs]
