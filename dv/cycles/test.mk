# Cycle counts of the specification's examples, from the retirement trace and the ITCM fetch
# requests that the fetch monitor of this folder prints from the top-level bench
CYCLES_DIR := $(BUILD)/cycles
TESTS += cycles

.PHONY: test-cycles

test-cycles: tb-build
	@mkdir -p $(CYCLES_DIR)
	@rm -f $(CYCLES_DIR)/status
	@echo "test-cycles: running, log in $(CYCLES_DIR)/test.log"
	@code=0; \
	{ test -x $(TB_BENCH) || { tail -n 30 $(TB_DIR)/build.log; echo "no testbench binary"; false; } && \
	  python3 dv/cycles/cycles.py $(TB_BENCH) $(CYCLES_DIR)/runs $(TEST_RUN_ARGS); \
	} >$(CYCLES_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(CYCLES_DIR)/test.log || true; \
	dv/test_result.sh record cycles $$code $(CYCLES_DIR)/test.log $(CYCLES_DIR)/status
