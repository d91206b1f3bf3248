$(eval $(call unit_test,fe,tb_fe,,+test=all))
