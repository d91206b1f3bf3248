`verilator_config
// The testbench builds its expectations on int and narrows them to the field widths on purpose
lint_off -rule WIDTHEXPAND -file "*tb_decode.sv"
lint_off -rule WIDTHTRUNC -file "*tb_decode.sv"
