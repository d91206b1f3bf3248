$(eval $(call unit_test,sram,tb_sram))
