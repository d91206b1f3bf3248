$(eval $(call unit_test,jtag,tb_jtag))
