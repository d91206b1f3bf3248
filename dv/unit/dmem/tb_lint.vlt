`verilator_config
// The parity test flips stored scrub setup bits by hierarchy, as an upset would
lint_off -rule MULTIDRIVEN -file "*hii_dmem_scrub.sv"
