+incdir+.
hii_secded_pkg.sv
hii_secded_enc.sv
hii_secded_dec.sv
hii_sram_sp.sv
hii_sram_macro.sv
hii_sync.sv
hii_rst_sync.sv
hii_clock_gate.sv
