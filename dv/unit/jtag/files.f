+incdir+../../../rtl
../../../rtl/hii_pkg.sv
../../../rtl/hii_dbg_pkg.sv
../../../rtl/hii_jtag_tap.sv
tb_jtag.sv
