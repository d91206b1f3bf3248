$(eval $(call unit_test,icache,tb_icache,$(QUICK_BUILD)))
$(eval $(call unit_test,icache-4k,tb_icache,$(QUICK_BUILD) -GICACHE_KB=4))
$(eval $(call unit_test,icache-16k,tb_icache,$(QUICK_BUILD) -GICACHE_KB=16))
