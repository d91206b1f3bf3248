$(eval $(call unit_test,axi,tb_axi))
