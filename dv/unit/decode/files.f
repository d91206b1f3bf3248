lint.vlt
tb_lint.vlt
+incdir+../../../rtl
../../../rtl/hii_pkg.sv
../../../rtl/hii_decode_pkg.sv
../../../rtl/hii_decode_flow.sv
../../../rtl/hii_decode_insn.sv
../../../rtl/hii_decode.sv
tb_decode.sv
