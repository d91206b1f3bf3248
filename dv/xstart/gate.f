+incdir+../../rtl
../../rtl/hii_pkg.sv
../../rtl/hii_secded_pkg.sv
../../rtl/hii_secded_enc.sv
../tb/tb_image_pkg.sv
xstart_pkg.sv
xstart_macro_check.sv
xstart_flop_check.sv
xstart_gate_check.sv
tb_xstart.sv
