-I../../rtl
../../rtl/hii_pkg.sv
../../rtl/hii_cfg_check.sv
../../rtl/hii_cluster_regs.sv
formal_cluster.sv
sva_cluster.sv
tb_sva_cluster.sv
