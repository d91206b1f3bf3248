# Programs of dv/tests/cases/top/ and random programs on hii_dsp_top against the reference model
TOP_RANDOM_SEEDS ?= 20
TOP_RANDOM_PACKETS ?= 300
TOP_RANDOM_EXT_SEEDS ?= 8
TB_DIR := $(BUILD)/tb
TB_BENCH := $(TB_DIR)/obj/Vtb_top
TB_SOURCES := dv/model/hii_iss.sv $(wildcard dv/tb/*.sv) \
  dv/tb/files.f dv/tb/lint.vlt
COV_TB_DIR := $(COV_DIR)/tb
COV_TB_BENCH := $(COV_TB_DIR)/obj/Vtb_top
TESTS += top

.PHONY: tb tb-build coverage-tb-build test-top coverage-top

tb: $(TB_BENCH)

$(TB_BENCH): $(RTL_SOURCES) $(TB_SOURCES)
	@mkdir -p $(TB_DIR)
	$(VERILATOR_SIM) $(SIM_SPLIT) -F dv/tb/files.f --top-module tb_top -Mdir $(TB_DIR)/obj

# The bench is built once for all tests that run it. A failed build leaves no binary, so
# that no test runs a stale one, and each of those tests fails with the build log.
tb-build:
	@mkdir -p $(TB_DIR)
	@$(MAKE) --no-print-directory $(TB_BENCH) >$(TB_DIR)/build.log 2>&1 || \
	  { rm -f $(TB_BENCH); echo "testbench build failed, log in $(TB_DIR)/build.log"; }

# Verilator itself skips the coverage build when no input has changed
coverage-tb-build:
	@mkdir -p $(COV_TB_DIR)
	@$(VERILATOR_SIM) $(SIM_SPLIT) $(VERILATOR_COVER_OPTIONS) -F dv/tb/files.f \
	  --top-module tb_top -Mdir $(COV_TB_DIR)/obj >$(COV_TB_DIR)/build.log 2>&1 || \
	  { rm -f $(COV_TB_BENCH); echo "testbench build failed, log in $(COV_TB_DIR)/build.log"; }

# $(call top_run,BENCH,BUILD_LOG,OUT_DIR,LOG,STATUS,SEEDS,PACKETS)
define top_run
@mkdir -p $(3) $(dir $(5))
@rm -f $(5)
@code=0; \
{ test -x $(1) || { tail -n 30 $(2); echo "no testbench binary"; false; } && \
  RANDOM_SEEDS=$(6) RANDOM_PACKETS=$(7) RANDOM_EXT_SEEDS=$(TOP_RANDOM_EXT_SEEDS) \
    dv/tb/run_top.sh $(1) $(3) $(TEST_RUN_ARGS); \
} >$(4) 2>&1 || code=$$?; \
grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(4) || true; \
dv/test_result.sh record top $$code $(4) $(5)
endef

test-top: tb-build
	@echo "test-top: running, log in $(TB_DIR)/test-top.log"
	$(call top_run,$(TB_BENCH),$(TB_DIR)/build.log,$(TB_DIR)/cases,$(TB_DIR)/test-top.log,$(BUILD)/top/status,$(TOP_RANDOM_SEEDS),$(TOP_RANDOM_PACKETS))

coverage-top: export COVERAGE_DIR = $(COV_DATA)
coverage-top: coverage-tb-build
	@mkdir -p $(COV_DATA)
	$(call top_run,$(COV_TB_BENCH),$(COV_TB_DIR)/build.log,$(COV_TB_DIR)/cases,$(COV_TB_DIR)/test-top.log,$(COV_DIR)/top/status,$(TOP_RANDOM_SEEDS),$(TOP_RANDOM_PACKETS))

# Mispredict penalty of every target offset and length, from the retirement trace
TESTS += penalty
.PHONY: test-penalty
test-penalty: tb-build
	@mkdir -p $(BUILD)/penalty
	@rm -f $(BUILD)/penalty/status
	@echo "test-penalty: running, log in $(BUILD)/penalty/test.log"
	@code=0; \
	{ test -x $(TB_BENCH) || { tail -n 30 $(TB_DIR)/build.log; echo "no testbench binary"; false; } && \
	  python3 dv/tb/penalty.py $(TB_BENCH) $(BUILD)/penalty; \
	} >$(BUILD)/penalty/test.log 2>&1 || code=$$?; \
	grep -E '^(worst|mispredict that fetches)' $(BUILD)/penalty/test.log || true; \
	dv/test_result.sh record penalty $$code $(BUILD)/penalty/test.log $(BUILD)/penalty/status

# More random programs than CI runs: make top-long [LONG_SEEDS=N LONG_EXT_SEEDS=N LONG_PACKETS=M]
LONG_SEEDS ?= 200
LONG_EXT_SEEDS ?= 100
LONG_PACKETS ?= 800
.PHONY: top-long
top-long: tb
	RANDOM_SEEDS=$(LONG_SEEDS) RANDOM_EXT_SEEDS=$(LONG_EXT_SEEDS) RANDOM_PACKETS=$(LONG_PACKETS) \
	  dv/tb/run_top.sh $(TB_BENCH) $(TB_DIR)/long $(TEST_RUN_ARGS)

# The cache programs and external random programs on benches built with ICACHE_KB 4 and 16,
# outside CI: make test-cache-sizes [CACHE_SIZE_EXT_SEEDS=N]
CACHE_SIZES := 4 16
CACHE_SIZE_EXT_SEEDS ?= 8
.PHONY: test-cache-sizes
test-cache-sizes: $(foreach size,$(CACHE_SIZES),$(BUILD)/tb_icache$(size)/obj/Vtb_top)
	@code=0; \
	for size in $(CACHE_SIZES); do \
	  echo "ICACHE_KB $$size"; \
	  CASES='cache_*' RANDOM_SEEDS=0 RANDOM_EXT_SEEDS=$(CACHE_SIZE_EXT_SEEDS) \
	    RANDOM_PACKETS=$(TOP_RANDOM_PACKETS) dv/tb/run_top.sh $(BUILD)/tb_icache$$size/obj/Vtb_top \
	    $(BUILD)/tb_icache$$size/cases $(TEST_RUN_ARGS) || code=1; \
	done; \
	exit $$code

# The upset probes of tb_upset read the tag RAM at its 8 KB width, and these runs inject no
# upsets, so their width warnings are waived here
$(BUILD)/tb_icache%/obj/Vtb_top: $(RTL_SOURCES) $(TB_SOURCES)
	@mkdir -p $(BUILD)/tb_icache$*
	$(VERILATOR_SIM) $(SIM_SPLIT) -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -F dv/tb/files.f \
	  --top-module tb_top -GIcacheKb=$* -Mdir $(BUILD)/tb_icache$*/obj
