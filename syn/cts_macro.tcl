# HOLD REPAIR NEXT TO MACROS
# The clock tree reaches each RAM macro over one long unbuffered wire, over
# 200 ps later than the flops, and every write-data input is then a hold
# endpoint. The long clock wires are buffered first, and hold is repaired with
# a larger buffer budget than the flow allows by default.
repair_clock_nets -max_wire_length 40
estimate_parasitics -placement
set hold_margin 0
if { [env_var_exists_and_non_empty HOLD_SLACK_MARGIN] } {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
