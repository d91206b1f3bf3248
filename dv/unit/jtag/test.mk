$(eval $(call unit_test,jtag,tb_jtag))
$(eval $(call unit_test,jtag-cluster,tb_jtag,-GCORES=2))
