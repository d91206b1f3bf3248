# Programs of dv/tests/cases/ and random programs on hii_dsp_top against the reference model
TOP_RANDOM_SEEDS ?= 20
TOP_RANDOM_PACKETS ?= 300
TB_DIR := $(BUILD)/tb
TB_BENCH := $(TB_DIR)/obj/Vtb_top
TB_SOURCES := dv/model/hii_iss.sv $(wildcard dv/tb/*.sv) \
  dv/tb/files.f dv/tb/lint.vlt
TESTS += top

.PHONY: tb test-top

tb: $(TB_BENCH)

$(TB_BENCH): $(RTL_SOURCES) $(TB_SOURCES)
	@mkdir -p $(TB_DIR)
	$(VERILATOR_SIM) -F dv/tb/files.f --top-module tb_top -Mdir $(TB_DIR)/obj

test-top:
	@mkdir -p $(TB_DIR) $(BUILD)/top
	@rm -f $(BUILD)/top/status
	@echo "test-top: building and running, log in $(TB_DIR)/test-top.log"
	@code=0; \
	{ $(MAKE) --no-print-directory tb && \
	  RANDOM_SEEDS=$(TOP_RANDOM_SEEDS) RANDOM_PACKETS=$(TOP_RANDOM_PACKETS) \
	    dv/tb/run_top.sh $(TB_BENCH) $(TB_DIR)/cases $(TEST_RUN_ARGS); \
	} >$(TB_DIR)/test-top.log 2>&1 || code=$$?; \
	grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(TB_DIR)/test-top.log || true; \
	dv/test_result.sh record top $$code $(TB_DIR)/test-top.log $(BUILD)/top/status

# Mispredict penalty of every target offset and length, from the retirement trace
TESTS += penalty
.PHONY: test-penalty
test-penalty:
	@mkdir -p $(BUILD)/penalty
	@rm -f $(BUILD)/penalty/status
	@echo "test-penalty: building and running, log in $(BUILD)/penalty/test.log"
	@code=0; \
	{ $(MAKE) --no-print-directory tb && \
	  python3 dv/tb/penalty.py $(TB_BENCH) $(BUILD)/penalty; \
	} >$(BUILD)/penalty/test.log 2>&1 || code=$$?; \
	grep -E '^worst' $(BUILD)/penalty/test.log || true; \
	dv/test_result.sh record penalty $$code $(BUILD)/penalty/test.log $(BUILD)/penalty/status

# More random programs than CI runs: make top-long [LONG_SEEDS=N LONG_PACKETS=M]
LONG_SEEDS ?= 200
LONG_PACKETS ?= 800
.PHONY: top-long
top-long: tb
	RANDOM_SEEDS=$(LONG_SEEDS) RANDOM_PACKETS=$(LONG_PACKETS) \
	  dv/tb/run_top.sh $(TB_BENCH) $(TB_DIR)/long $(TEST_RUN_ARGS)
