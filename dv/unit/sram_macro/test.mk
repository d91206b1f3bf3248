$(eval $(call unit_test,sram-macro,tb_sram,$(SRAM_SIM_MODELS)))
