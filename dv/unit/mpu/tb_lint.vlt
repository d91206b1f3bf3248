`verilator_config
// The reference model computes on int and longint and narrows to the register width on purpose
lint_off -rule WIDTHEXPAND -file "*tb_*.sv"
lint_off -rule WIDTHTRUNC -file "*tb_*.sv"
// The testbench looks only at the fields it checks
lint_off -rule UNUSEDSIGNAL -file "*tb_*.sv"
// The parity test flips stored configuration bits by hierarchy, as an upset would
lint_off -rule MULTIDRIVEN -file "*hii_mpu.sv"
