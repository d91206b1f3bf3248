`verilator_config
// The parity test flips stored configuration bits by hierarchy, as an upset would
lint_off -rule MULTIDRIVEN -file "*hii_intc.sv"
