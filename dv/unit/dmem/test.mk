$(eval $(call unit_test,dmem,tb_dmem,,+hii_sram_init=zero))
$(eval $(call unit_test,dmem-small,tb_dmem,-GDTCM_WORDS=8192 -GBANKS=8,+hii_sram_init=zero))
