`verilator_config
// The testbench sets a time unit and the RTL takes the default
lint_off -rule TIMESCALEMOD
