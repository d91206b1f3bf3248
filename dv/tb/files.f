lint.vlt
-F ../../rtl/hii_dsp_top.f
../model/hii_iss.sv
tb_image_pkg.sv
tb_random_pkg.sv
tb_reg_upset.sv
tb_upset.sv
tb_cover.sv
tb_top.sv
