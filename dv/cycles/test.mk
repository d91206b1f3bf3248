# Cycle counts of the specification's examples, from the retirement trace and the ITCM fetch
# requests of the top-level bench with a fetch monitor bound in
CYCLES_DIR := $(BUILD)/cycles
CYCLES_BENCH := $(CYCLES_DIR)/obj/Vtb_top
CYCLES_SOURCES := dv/model/hii_iss.sv $(wildcard dv/tb/*.sv dv/dma/*.sv) dv/tb/files.f \
  dv/tb/lint.vlt dv/cycles/files.f $(wildcard dv/cycles/*.sv)
TESTS += cycles

.PHONY: test-cycles cycles-build

$(CYCLES_BENCH): $(RTL_SOURCES) $(CYCLES_SOURCES)
	@mkdir -p $(CYCLES_DIR)
	$(VERILATOR_SIM) $(SIM_SPLIT) -F dv/cycles/files.f --top-module tb_top -Mdir $(CYCLES_DIR)/obj

# A failed build leaves no binary, so that the test fails with the build log
cycles-build:
	@mkdir -p $(CYCLES_DIR)
	@$(MAKE) --no-print-directory $(CYCLES_BENCH) >$(CYCLES_DIR)/build.log 2>&1 || \
	  { rm -f $(CYCLES_BENCH); echo "cycle bench build failed, log in $(CYCLES_DIR)/build.log"; }

test-cycles: cycles-build
	@rm -f $(CYCLES_DIR)/status
	@echo "test-cycles: running, log in $(CYCLES_DIR)/test.log"
	@code=0; \
	{ test -x $(CYCLES_BENCH) || { tail -n 30 $(CYCLES_DIR)/build.log; echo "no testbench binary"; false; } && \
	  python3 dv/cycles/cycles.py $(CYCLES_BENCH) $(CYCLES_DIR)/runs $(TEST_RUN_ARGS); \
	} >$(CYCLES_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(CYCLES_DIR)/test.log || true; \
	dv/test_result.sh record cycles $$code $(CYCLES_DIR)/test.log $(CYCLES_DIR)/status
