$(eval $(call unit_test,err,tb_err_unit,$(QUICK_BUILD)))
$(eval $(call unit_test,err-banks8,tb_err_unit,$(QUICK_BUILD) -GDTCM_BANKS=8))
