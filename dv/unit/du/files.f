lint.vlt
+incdir+../../../rtl
tb_lint.vlt
../../../rtl/hii_pkg.sv
../../../rtl/hii_dbg_pkg.sv
../../../rtl/hii_core_pkg.sv
../../../rtl/hii_arith_pkg.sv
../../../rtl/hii_du_regs.sv
../../../rtl/hii_du_mac.sv
../../../rtl/hii_du_alu.sv
../../../rtl/hii_du_shift.sv
../../../rtl/hii_du.sv
tb_du.sv
