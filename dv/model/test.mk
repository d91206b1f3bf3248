$(eval $(call unit_test,iss,test_iss))
$(eval $(call unit_test,share,test_share))
