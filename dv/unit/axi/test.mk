$(eval $(call unit_test,axi,tb_axi))
$(eval $(call unit_test,axi-cluster,tb_axi,-GCORES=2))
