-I../../rtl
../../rtl/hii_pkg.sv
../../rtl/hii_dbg_pkg.sv
../../rtl/hii_core_pkg.sv
../../rtl/hii_pfu_dispatch.sv
../../rtl/hii_pfu_alt.sv
../../rtl/hii_pfu_irq.sv
../../rtl/hii_pfu_commit.sv
../../rtl/hii_pfu_resolve.sv
../../rtl/hii_pfu_check.sv
../../rtl/hii_pfu.sv
../../rtl/hii_hazard.sv
repeat_program.sv
repeat_reference.sv
formal_repeat.sv
formal_restore.sv
sva_repeat.sv
tb_sva_repeat.sv
sva_restore.sv
tb_sva_restore.sv
