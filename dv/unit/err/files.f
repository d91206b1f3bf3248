tb_lint.vlt
+incdir+../../../rtl
../../../rtl/hii_pkg.sv
../../../rtl/hii_cfg_check.sv
../../../rtl/hii_err_unit.sv
tb_err_unit.sv
