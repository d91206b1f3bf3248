$(eval $(call unit_test,xmem,tb_xmem))
