$(eval $(call unit_test,itcm,tb_itcm,,+hii_sram_init=zero))
$(eval $(call unit_test,itcm-small,tb_itcm,-GITCM_WORDS=2048 -GSCRUB_INTERVAL=1,+hii_sram_init=zero))
$(eval $(call unit_test,itcm-scrub,tb_itcm,-GITCM_WORDS=2048 -GSCRUB_INTERVAL=9,+hii_sram_init=zero))
$(eval $(call unit_test,itcm-reset,tb_itcm_reset,$(QUICK_BUILD),+hii_sram_init=zero))
