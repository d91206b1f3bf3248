$(eval $(call unit_test,intc,tb_intc))
$(eval $(call unit_test,intc-lines8,tb_intc,-GIRQ_LINES=8))
$(eval $(call unit_test,intc-lines64,tb_intc,-GIRQ_LINES=64))
$(eval $(call unit_test,intc-top,tb_irq_top,$(QUICK_BUILD)))
