$(eval $(call unit_test,mpu,tb_mpu))
