$(eval $(call unit_test,dbg,tb_dbg))
$(eval $(call unit_test,dbg-mem,tb_dbg_mem,,+hii_sram_init=zero))
