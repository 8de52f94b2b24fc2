`verilator_config

// Count coverage on the design only. The testbench, its checkers and the macro models
// would otherwise add points that no design test is meant to close.
coverage_off -file "dv/*"
