`verilator_config

// Each trip edge takes its place from the edge before it. With the data-flow optimizer off,
// this array is taken for a combinational loop and settled by iteration, which costs
// evaluation time only.
lint_off -rule UNOPTFLAT -file "*rtl/ctrl/gq_trip_fifo.v" -match "*rise_rank*"
