lint.vlt
+incdir+../../../rtl
tb_lint.vlt
../../../rtl/hii_pkg.sv
../../../rtl/hii_dbg_pkg.sv
../../../rtl/hii_core_pkg.sv
../../../rtl/hii_arith_pkg.sv
../../../rtl/hii_agu_addr.sv
../../../rtl/hii_agu_adop.sv
../../../rtl/hii_agu.sv
tb_agu.sv
