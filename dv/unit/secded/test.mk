$(eval $(call unit_test,secded,tb_secded))
