tb_lint.vlt
+incdir+../../../rtl
../../../rtl/hii_pkg.sv
../../../rtl/hii_cfg_check.sv
../../../rtl/hii_cluster_regs.sv
cluster_regs_model.sv
tb_cluster_regs.sv
