$(eval $(call unit_test,cluster,tb_cluster_regs))
$(eval $(call unit_test,cluster-cores1,tb_cluster_regs,-GCORES=1))
