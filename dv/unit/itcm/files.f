-F ../../../rtl/prim.f
../../../rtl/hii_pkg.sv
../../../rtl/hii_ecc_queue.sv
../../../rtl/hii_itcm_scrub.sv
../../../rtl/hii_itcm.sv
tb_itcm.sv
tb_itcm_reset.sv
