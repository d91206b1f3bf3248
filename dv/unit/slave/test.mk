$(eval $(call unit_test,slave,tb_sys_slave,$(QUICK_BUILD),+hii_sram_init=zero))
$(eval $(call unit_test,slave-small,tb_sys_slave,$(QUICK_BUILD) -GITCM_WORDS=2048 -GDTCM_WORDS=8192 -GBANKS=8,+hii_sram_init=zero))
$(eval $(call unit_test,slave-map,tb_slave_cluster,-GCORES=1))
$(eval $(call unit_test,slave-cluster,tb_slave_cluster,-GCORES=2))
