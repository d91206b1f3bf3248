# rst_ni asserted just before clk_i edges on the macro build, whose SRAM macro models see their
# enables RESET_RACE_DELAY_PS late: every memory word must keep its last written value, or for
# the write presented at the reset edge its old or its new value
RESET_RACE_DIR := $(BUILD)/reset-race
RESET_RACE_RESETS ?= 200
RESET_RACE_DELAY_PS ?= 3000
TESTS += reset-race

.PHONY: test-reset-race
test-reset-race:
	@mkdir -p $(RESET_RACE_DIR)
	@rm -f $(RESET_RACE_DIR)/status $(RESET_RACE_DIR)/obj/Vtb_reset_race
	@echo "test-reset-race: building and running, log in $(RESET_RACE_DIR)/test.log"
	@code=0; \
	{ python3 dv/asm/hiias.py dv/tests/cases/reset_race/reset_race.s \
	    -o $(RESET_RACE_DIR)/reset_race.img && \
	  $(VERILATOR_SIM) $(UNIT_BUILD_OPTIONS) --timescale 1ns/10ps -F dv/reset_race/files.f \
	    --top-module tb_reset_race -Mdir $(RESET_RACE_DIR)/obj && \
	  $(call trim_objects,$(RESET_RACE_DIR)/obj) && \
	  timeout $(TEST_TIMEOUT) $(RESET_RACE_DIR)/obj/Vtb_reset_race $(TEST_RUN_ARGS) \
	    +prog=$(RESET_RACE_DIR)/reset_race.img +resets=$(RESET_RACE_RESETS) \
	    +enable_delay_ps=$(RESET_RACE_DELAY_PS); \
	} >$(RESET_RACE_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^(reset_race|FAIL)' $(RESET_RACE_DIR)/test.log | head -20 || true; \
	dv/test_result.sh record reset-race $$code $(RESET_RACE_DIR)/test.log $(RESET_RACE_DIR)/status
