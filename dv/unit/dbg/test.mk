$(eval $(call unit_test,dbg,tb_dbg,$(QUICK_BUILD)))
$(eval $(call unit_test,dbg-cluster,tb_dbg_cluster))
$(eval $(call unit_test,dbg-mem,tb_dbg_mem,,+hii_sram_init=zero))
$(eval $(call unit_test,dbg-trst,tb_dbg_trst,$(QUICK_BUILD)))
$(eval $(call unit_test,run,tb_run_top,,+hii_sram_init=zero +run_image=$(BUILD)/run/run_prog.img))

# The run-control program is assembled before the bench runs
$(BUILD)/run/run_prog.img: dv/tests/cases/dbg/run_prog.s dv/asm/hiias.py
	@mkdir -p $(@D)
	python3 dv/asm/hiias.py -o $@ $<

test-run coverage-run: $(BUILD)/run/run_prog.img
