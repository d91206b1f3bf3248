# Programs of dv/tests/cases/top/ and random programs on hii_dsp_top against the reference model
TOP_RANDOM_SEEDS ?= 20
TOP_RANDOM_PACKETS ?= 300
TOP_RANDOM_EXT_SEEDS ?= 8
TB_DIR := $(BUILD)/tb
TB_BENCH := $(TB_DIR)/obj/Vtb_top
TB_SOURCES := dv/model/hii_iss.sv \
  $(wildcard dv/tb/*.sv dv/dma/*.sv dv/jtag/*.sv dv/cycles/*.sv dv/latency/*.sv) dv/tb/files.f \
  dv/tb/lint.vlt
COV_TB_DIR := $(COV_DIR)/tb
COV_TB_BENCH := $(COV_TB_DIR)/obj/Vtb_top
TESTS += top

.PHONY: tb tb-build coverage-tb-build test-top coverage-top

tb: $(TB_BENCH)

$(TB_BENCH): $(RTL_SOURCES) $(TB_SOURCES)
	@mkdir -p $(TB_DIR)
	$(VERILATOR_SIM) $(SIM_SPLIT) -F dv/tb/files.f --top-module tb_top -Mdir $(TB_DIR)/obj
	$(call trim_objects,$(TB_DIR)/obj)

# TOP-LEVEL BENCHES
# tb_top is built once per parameter set and kind of build, and every program, seed and script
# of that set runs on that one binary:
#   build/tb            default parameters, optimized, with the fetch monitor and the ITCM DMA
#                       traffic of dv/cycles and the dispatch monitor, DTCM DMA traffic and
#                       W-hold forcing of dv/latency bound in (each idle without its plusarg:
#                       +fetch_trace, +itcm_dma, +dispatch_trace, +dtcm_dma, +whold_force);
#                       test-top, penalty, kernels, cycles, latency, jtag-top,
#                       jtag-boot, adc, irq-random, the upset tests and the long runs
#   build/tb-small      every parameter at its small end, and build/tb-large at its large end,
#                       optimized (test-top-small, test-top-large, top-ends-long)
#   build/coverage/tb   default parameters with line, branch and functional coverage points
#                       (make coverage)
# The netlist bench of make gate-sim (tools/gatesim.mk) is built outside CI.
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
	  --top-module tb_top -Mdir $(COV_TB_DIR)/obj >$(COV_TB_DIR)/build.log 2>&1 && \
	  $(call trim_objects,$(COV_TB_DIR)/obj) || \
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

# THE TOP AT ITS PARAMETER ENDS
# The bench is built twice more, with every parameter of the top at its small and at its large
# end, and runs there the directed programs that fit, random programs from the ITCM and from
# external memory, the kernels and the upset classes (dv/tb/run_end.sh). test-top-small and
# test-top-large run fixed-seed subsets in make test. make top-ends-long runs the longer set.
# These benches are optimized as the default one is. Their make test runs take about six times
# the CPU time without optimization, more than the build saves.
END_PARAMS_small := ItcmKb=8 DtcmKb=16 DtcmBanks=8 IcacheKb=4 IrqLines=8
END_PARAMS_large := ItcmKb=64 DtcmKb=64 DtcmBanks=16 IcacheKb=16 IrqLines=64
END_CASES := cache_* dma_tcm_ends irq_line_ends
END_OPTIONS := --cases "$(END_CASES)" --seeds 4 --ext-seeds 2 \
  --upset "--single 20 --double 10 --register 10 --cache 10 --cache-double 6"
END_LONG_OPTIONS := --seeds 40 --ext-seeds 20 \
  --upset "--single 1000 --double 200 --register 200 --cache 300 --cache-double 100"

# $(call top_end,END) registers tb-END, test-top-END and top-END-long
define top_end
TESTS += top-$(1)
.PHONY: tb-$(1) tb-$(1)-build test-top-$(1) top-$(1)-long

tb-$(1): $(BUILD)/tb-$(1)/obj/Vtb_top

$(BUILD)/tb-$(1)/obj/Vtb_top: $(RTL_SOURCES) $(TB_SOURCES)
	@mkdir -p $(BUILD)/tb-$(1)
	$(VERILATOR_SIM) $(SIM_SPLIT) -F dv/tb/files.f --top-module tb_top \
	  $(addprefix -G,$(END_PARAMS_$(1))) -Mdir $(BUILD)/tb-$(1)/obj
	$$(call trim_objects,$(BUILD)/tb-$(1)/obj)

tb-$(1)-build:
	@mkdir -p $(BUILD)/tb-$(1)
	@$(MAKE) --no-print-directory $(BUILD)/tb-$(1)/obj/Vtb_top >$(BUILD)/tb-$(1)/build.log 2>&1 || \
	  { rm -f $(BUILD)/tb-$(1)/obj/Vtb_top; echo "testbench build failed, log in $(BUILD)/tb-$(1)/build.log"; }

test-top-$(1): tb-$(1)-build test-iss
	@mkdir -p $(BUILD)/top-$(1)
	@rm -f $(BUILD)/top-$(1)/status
	@echo "test-top-$(1): running, log in $(BUILD)/top-$(1)/test.log"
	@code=0; \
	{ test -x $(BUILD)/tb-$(1)/obj/Vtb_top || { tail -n 30 $(BUILD)/tb-$(1)/build.log; echo "no testbench binary"; false; } && \
	  ISS_BENCH=$(KERN_ISS) dv/tb/run_end.sh $(BUILD)/tb-$(1)/obj/Vtb_top $(BUILD)/top-$(1) $(END_OPTIONS) -- $(TEST_RUN_ARGS); \
	} >$(BUILD)/top-$(1)/test.log 2>&1 || code=$$$$?; \
	grep -E '^(testbench|step|fir64-rate)' $(BUILD)/top-$(1)/test.log || true; \
	dv/test_result.sh record top-$(1) $$$$code $(BUILD)/top-$(1)/test.log $(BUILD)/top-$(1)/status

top-$(1)-long: tb-$(1) test-iss
	ISS_BENCH=$(KERN_ISS) dv/tb/run_end.sh $(BUILD)/tb-$(1)/obj/Vtb_top $(BUILD)/top-$(1)-long $(END_LONG_OPTIONS) -- \
	  $(TEST_RUN_ARGS)
endef

$(foreach end,small large,$(eval $(call top_end,$(end))))

.PHONY: top-ends-long
top-ends-long: top-small-long top-large-long

# THE CLUSTER BUILD
# tb-cluster is the bench with CORES = 2 (TB_CLUSTER hands the parameter to the top), built once
# and optimized. test-top-cluster runs on it every program of dv/tests/cases/cluster at each of
# CLUSTER_SEEDS (the seed shapes memory latency and DMA traffic), then a subset of the
# top-level programs and random programs with core 1 held by fetch_en_i low (+hold_core1).
# make test-top-share runs the top-level programs on the default bench with the shared DTCM
# reference in the path of every core-0 read (+share_check).
CLUSTER_DIR := $(BUILD)/tb-cluster
TESTS += top-cluster
CLUSTER_BENCH := $(CLUSTER_DIR)/obj/Vtb_top
CLUSTER_SEEDS ?= 1 2 3 4
CLUSTER_HELD_CASES := alu_* load_store bank_* mac_* addr_* irq_edge_single irq_nest_priority \
  irq_entry_flushed idle_wake xmem_load_store xmem_fifo_irq xmem_wbuf_full kernel_fir64 \
  kernel_fft16 dma_race dma_read cache_hit_rate trap_reti xmem_kept_*
CLUSTER_HELD_SEEDS ?= 4

.PHONY: tb-cluster tb-cluster-build test-top-cluster test-top-share

tb-cluster: $(CLUSTER_BENCH)

$(CLUSTER_BENCH): $(RTL_SOURCES) $(TB_SOURCES)
	@mkdir -p $(CLUSTER_DIR)
	$(VERILATOR_SIM) $(SIM_SPLIT) -DTB_CLUSTER -GCORES=2 -F dv/tb/files.f --top-module tb_top \
	  -Mdir $(CLUSTER_DIR)/obj

tb-cluster-build:
	@mkdir -p $(CLUSTER_DIR)
	@$(MAKE) --no-print-directory $(CLUSTER_BENCH) >$(CLUSTER_DIR)/build.log 2>&1 || \
	  { rm -f $(CLUSTER_BENCH); echo "testbench build failed, log in $(CLUSTER_DIR)/build.log"; }

test-top-cluster: tb-cluster-build
	@mkdir -p $(BUILD)/top-cluster
	@rm -f $(BUILD)/top-cluster/status
	@echo "test-top-cluster: running, log in $(BUILD)/top-cluster/test.log"
	@code=0; \
	{ test -x $(CLUSTER_BENCH) || { tail -n 30 $(CLUSTER_DIR)/build.log; echo "no testbench binary"; false; } && \
	  { CASE_DIR=dv/tests/cases/cluster PROGRAM_SEEDS="$(CLUSTER_SEEDS)" RANDOM_SEEDS=0 \
	      RANDOM_EXT_SEEDS=0 dv/tb/run_top.sh $(CLUSTER_BENCH) $(CLUSTER_DIR)/cases \
	      $(TEST_RUN_ARGS) || code=$$?; } && \
	  CASES="$(CLUSTER_HELD_CASES)" RANDOM_SEEDS=$(CLUSTER_HELD_SEEDS) RANDOM_EXT_SEEDS=0 \
	    dv/tb/run_top.sh $(CLUSTER_BENCH) $(CLUSTER_DIR)/held $(TEST_RUN_ARGS) +hold_core1 && \
	  test $$code -eq 0; \
	} >$(BUILD)/top-cluster/test.log 2>&1 || code=$$?; \
	grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED|SKIP) |passed, ' $(BUILD)/top-cluster/test.log || true; \
	dv/test_result.sh record top-cluster $$code $(BUILD)/top-cluster/test.log $(BUILD)/top-cluster/status

test-top-share: tb-build
	@mkdir -p $(BUILD)/top-share
	@rm -f $(BUILD)/top-share/status
	@echo "test-top-share: running, log in $(BUILD)/top-share/test.log"
	@code=0; \
	{ test -x $(TB_BENCH) || { tail -n 30 $(TB_DIR)/build.log; echo "no testbench binary"; false; } && \
	  RANDOM_SEEDS=4 RANDOM_EXT_SEEDS=2 dv/tb/run_top.sh $(TB_BENCH) $(BUILD)/top-share/cases \
	    $(TEST_RUN_ARGS) +share_check; \
	} >$(BUILD)/top-share/test.log 2>&1 || code=$$?; \
	grep -E '^[a-z0-9_]+ +(FAIL|KNOWN|FIXED) |passed, ' $(BUILD)/top-share/test.log || true; \
	dv/test_result.sh record top-share $$code $(BUILD)/top-share/test.log $(BUILD)/top-share/status

# make test-cluster-dry checks the cluster programs themselves without the design: two models
# step in random order over one memory (dv/model/cluster_dry_run.sv) at each seed of
# CLUSTER_DRY_SEEDS, and every run must halt on both cores and end with the program's expected
# words.
CLUSTER_DRY_DIR := $(BUILD)/cluster-dry
CLUSTER_DRY_SEEDS ?= 1 2 3 4 5 6 7 8
CLUSTER_DRY_FILES := dv/tb/lint.vlt rtl/hii_pkg.sv dv/model/hii_iss.sv dv/tb/tb_image_pkg.sv \
  dv/tb/tb_share_pkg.sv dv/tb/axi_mem_model.sv dv/tb/xmem_fifo_pkg.sv dv/tb/xmem_dev_pkg.sv \
  dv/model/cluster_dry_run.sv
TESTS += cluster-dry

.PHONY: test-cluster-dry
test-cluster-dry:
	@mkdir -p $(CLUSTER_DRY_DIR)
	@rm -f $(CLUSTER_DRY_DIR)/status
	@echo "test-cluster-dry: building and running, log in $(CLUSTER_DRY_DIR)/test.log"
	@code=0; passed=0; failed=0; \
	{ $(VERILATOR_SIM) $(QUICK_BUILD) $(CLUSTER_DRY_FILES) --top-module cluster_dry_run \
	    -Mdir $(CLUSTER_DRY_DIR)/obj && \
	  for source in dv/tests/cases/cluster/*.s; do \
	    name=$$(basename $$source .s); \
	    expect=$$(sed -n 's/^; bench: +expect_words=//p' $$source); \
	    python3 dv/asm/hiias.py $$source -o $(CLUSTER_DRY_DIR)/$$name.img || { failed=$$((failed + 1)); continue; }; \
	    for seed in $(CLUSTER_DRY_SEEDS); do \
	      if $(CLUSTER_DRY_DIR)/obj/Vcluster_dry_run +prog=$(CLUSTER_DRY_DIR)/$$name.img +seed=$$seed \
	          $${expect:++check=$$expect} >$(CLUSTER_DRY_DIR)/$$name.s$$seed.log 2>&1 && \
	          grep -qx "1 passed, 0 failed" $(CLUSTER_DRY_DIR)/$$name.s$$seed.log; then \
	        passed=$$((passed + 1)); \
	      else \
	        failed=$$((failed + 1)); \
	        echo "$$name seed $$seed FAIL $$(grep -m1 FAIL $(CLUSTER_DRY_DIR)/$$name.s$$seed.log)"; \
	      fi; \
	    done; \
	  done && \
	  echo "$$passed passed, $$failed failed" && \
	  test $$failed -eq 0; \
	} >$(CLUSTER_DRY_DIR)/test.log 2>&1 || code=$$?; \
	dv/test_result.sh record cluster-dry $$code $(CLUSTER_DRY_DIR)/test.log $(CLUSTER_DRY_DIR)/status
