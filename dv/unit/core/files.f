tb_lint.vlt
-F ../../../rtl/hii_dsp_top.f
tb_core.sv
