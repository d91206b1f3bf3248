# Debug over JTAG: each program of this folder on the top-level bench beside its JTAG case of
# tb_jtag_cases.sv, then random programs halted and stepped over JTAG.
JTAG_TOP_DIR := $(BUILD)/jtag-top
TESTS += jtag-top
JTAG_SEEDS ?= 4
JTAG_PACKETS ?= 200

.PHONY: test-jtag-top

# The top-level bench also compiles the JTAG cases of this folder
$(BUILD)/tb/obj/Vtb_top: $(wildcard dv/jtag/*.sv)

test-jtag-top: tb-build
	@mkdir -p $(JTAG_TOP_DIR)
	@rm -f $(JTAG_TOP_DIR)/status
	@echo "test-jtag-top: running, log in $(JTAG_TOP_DIR)/test.log"
	@code=0; \
	{ test -x $(TB_BENCH) || { tail -n 30 $(TB_DIR)/build.log; echo "no testbench binary"; false; } && \
	  RANDOM_SEEDS=$(JTAG_SEEDS) RANDOM_PACKETS=$(JTAG_PACKETS) \
	    dv/jtag/run_jtag.sh $(TB_BENCH) $(JTAG_TOP_DIR) $(TEST_RUN_ARGS); \
	} >$(JTAG_TOP_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^jtag_[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(JTAG_TOP_DIR)/test.log || true; \
	dv/test_result.sh record jtag-top $$code $(JTAG_TOP_DIR)/test.log $(JTAG_TOP_DIR)/status

# The JTAG cases before the first packet after reset alone, for mutant runs; not in make test,
# where test-jtag-top runs them with the others
JTAG_BOOT_DIR := $(BUILD)/jtag-boot
.PHONY: test-jtag-boot

test-jtag-boot: tb-build
	@mkdir -p $(JTAG_BOOT_DIR)
	@rm -f $(JTAG_BOOT_DIR)/status
	@echo "test-jtag-boot: running, log in $(JTAG_BOOT_DIR)/test.log"
	@code=0; \
	{ test -x $(TB_BENCH) || { tail -n 30 $(TB_DIR)/build.log; echo "no testbench binary"; false; } && \
	  CASES="jtag_boot_*" RANDOM_SEEDS=0 dv/jtag/run_jtag.sh $(TB_BENCH) $(JTAG_BOOT_DIR) $(TEST_RUN_ARGS); \
	} >$(JTAG_BOOT_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^jtag_[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(JTAG_BOOT_DIR)/test.log || true; \
	dv/test_result.sh record jtag-boot $$code $(JTAG_BOOT_DIR)/test.log $(JTAG_BOOT_DIR)/status

# Every JTAG program at bench seeds 1 to JTAG_SEED_LAST on the top-level bench, so that the TCK
# period and phase and the host's timing against reset vary; outside make test, because the 130
# runs take far longer than the rest of the JTAG tests
JTAG_SEEDS_DIR := $(BUILD)/jtag-seeds
JTAG_SEED_LAST ?= 10
JTAG_SEED_JOBS ?= 3
.PHONY: jtag-seeds

jtag-seeds: tb-build
	@mkdir -p $(JTAG_SEEDS_DIR)
	@echo "jtag-seeds: running, log in $(JTAG_SEEDS_DIR)/test.log"
	@code=0; \
	{ test -x $(TB_BENCH) || { tail -n 30 $(TB_DIR)/build.log; echo "no testbench binary"; false; } && \
	  BENCH_SEEDS="$$(seq -s ' ' 1 $(JTAG_SEED_LAST))" RANDOM_SEEDS=0 RUN_JOBS=$(JTAG_SEED_JOBS) \
	    dv/jtag/run_jtag.sh $(TB_BENCH) $(JTAG_SEEDS_DIR) $(TEST_RUN_ARGS); \
	} >$(JTAG_SEEDS_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^jtag_[a-z0-9_]+@[0-9]+ +(FAIL|KNOWN|FIXED) |passed, ' $(JTAG_SEEDS_DIR)/test.log || true; \
	exit $$code
