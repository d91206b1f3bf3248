`verilator_config
// The reference model computes on int and longint and narrows to the port widths on purpose
lint_off -rule WIDTHEXPAND -file "*tb_*.sv"
lint_off -rule WIDTHTRUNC -file "*tb_*.sv"
