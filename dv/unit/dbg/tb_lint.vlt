`verilator_config
// The bench mixes int addresses with the port widths and delays computed at run time on purpose
lint_off -rule WIDTHEXPAND -file "*tb_*.sv"
lint_off -rule WIDTHTRUNC -file "*tb_*.sv"
lint_off -rule ZERODLY -file "*tb_dbg.sv"
// The parity test flips stored debug register bits by hierarchy, as an upset would
lint_off -rule MULTIDRIVEN -file "*hii_dbg.sv"
