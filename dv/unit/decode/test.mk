$(eval $(call unit_test,decode,tb_decode,$(QUICK_BUILD)))
