`verilator_config
// The bench mixes int addresses with the port widths and delays computed at run time on purpose
lint_off -rule WIDTHEXPAND -file "*tb_*.sv"
lint_off -rule WIDTHTRUNC -file "*tb_*.sv"
lint_off -rule ZERODLY -file "*tb_dbg.sv"
