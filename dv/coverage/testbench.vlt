`verilator_config

// Testbench classes and unit testbenches carry no counters. Counting them
// would only slow the runs and grow the compile of the top-level classes.
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/model/*"
