$(eval $(call unit_test,agu,tb_agu,$(QUICK_BUILD)))
