$(eval $(call unit_test,core,tb_core))
