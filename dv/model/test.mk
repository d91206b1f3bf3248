$(eval $(call unit_test,iss,test_iss))
