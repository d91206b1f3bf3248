$(eval $(call unit_test,clock-gate,tb_clock_gate))
