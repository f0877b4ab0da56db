# HOLD REPAIR NEXT TO MACROS
# The clock tree reaches each RAM macro over one long unbuffered wire, over
# 200 ps later than the flops, and every write-data input is then a hold
# endpoint. The long clock wires are buffered first, and hold is repaired with
# a larger buffer budget than the flow allows by default.
repair_clock_nets -max_wire_length 40
estimate_parasitics -placement
repair_timing -hold -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
