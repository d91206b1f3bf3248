`verilator_config
// The PDK's SRAM models are read as they ship, so their style warnings are waived
lint_off -file "*/sg13g2_sram/verilog/*"
