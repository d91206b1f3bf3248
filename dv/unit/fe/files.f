+incdir+../../../rtl
../../../rtl/hii_pkg.sv
../../../rtl/hii_btb.sv
../../../rtl/hii_iq.sv
../../../rtl/hii_fetch.sv
tb_fe.sv
