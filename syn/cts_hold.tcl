# HOLD REPAIR AFTER CLOCK TREE SYNTHESIS
# Every output port driven by a flop must hold its data 5 % of the period past
# the edge, so each one takes a chain of hold buffers, which in a unit with
# many outputs is more than the flow's budget of 20 % of the cells. The clock tree also
# reaches each RAM macro over one long unbuffered wire, over 200 ps later than
# the flops, and every write-data input is then a hold endpoint. The long
# clock wires are buffered first, and hold is repaired with a budget of 60 %.
repair_clock_nets -max_wire_length 40
estimate_parasitics -placement
set hold_margin 0
if { [env_var_exists_and_non_empty HOLD_SLACK_MARGIN] } {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60 -verbose

# Hold buffers crowd at the pins of a unit with wide outputs, such as the
# weight bank's row data, where the default displacement limit of detailed
# placement can leave some of them unplaced. They are then let move further.
if { [catch { detailed_placement } message] } {
  puts "detailed placement failed ($message), trying again with a larger displacement"
  detailed_placement -max_displacement {2000 400}
}
check_placement -verbose
