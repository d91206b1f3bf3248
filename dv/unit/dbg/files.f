tb_lint.vlt
-F ../../../rtl/hii_dsp_top.f
../../model/hii_iss.sv
../../tb/tb_image_pkg.sv
tb_dbg_tcm.sv
tb_dbg_dma.sv
tb_dbg_mem.sv
tb_dbg.sv
tb_dbg_cluster.sv
tb_run_top.sv
tb_dbg_trst.sv
