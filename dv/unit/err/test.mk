$(eval $(call unit_test,err,tb_err_unit))
$(eval $(call unit_test,err-banks8,tb_err_unit,-GDTCM_BANKS=8))
