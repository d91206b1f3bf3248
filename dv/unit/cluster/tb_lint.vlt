`verilator_config
// The parity test flips stored bits by hierarchy, as an upset would
lint_off -rule MULTIDRIVEN -file "*hii_cluster_regs.sv"
// The testbench looks only at the fields it checks
lint_off -rule UNUSEDSIGNAL -file "*tb_*.sv"
