+incdir+../../rtl
-F ../../rtl/hii_dsp_top.f
../tb/tb_image_pkg.sv
xstart_pkg.sv
xstart_macro_check.sv
xstart_flop_check.sv
xstart_gate_check.sv
tb_xstart.sv
