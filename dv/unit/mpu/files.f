tb_lint.vlt
+incdir+../../../rtl
../../../rtl/hii_pkg.sv
../../../rtl/hii_cfg_check.sv
../../../rtl/hii_mpu.sv
../../../rtl/hii_mpu_check.sv
tb_mpu.sv
