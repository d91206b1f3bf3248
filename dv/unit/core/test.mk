$(eval $(call unit_test,core,tb_core))
$(eval $(call unit_test,core-cluster,tb_core,-GCLUSTER=1))
