$(eval $(call unit_test,sync,tb_sync))
