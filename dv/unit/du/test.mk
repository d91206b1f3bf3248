$(eval $(call unit_test,du,tb_du))
