`verilator_config
// The testbench injects parity errors through a task of the unit that writes its parity registers
lint_off -rule MULTIDRIVEN -file "*rtl/hii_pfu.sv"
// The testbench sets a time unit and the RTL takes the default
lint_off -rule TIMESCALEMOD
