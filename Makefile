SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

BUILD := build

include tools/tools.mk

# FILE LISTS
PRIM_LIST := rtl/prim.f
TOP_LIST := rtl/hii_dsp_top.f
PRIM_TOPS := hii_secded_enc hii_secded_dec hii_sram_sp hii_sync hii_rst_sync hii_clock_gate
TOP := hii_dsp_top
RTL_SOURCES := $(sort $(wildcard rtl/*.sv rtl/*.svh))

# The top-level checks run once rtl/hii_dsp_top.sv exists
TOP_SOURCE := $(wildcard rtl/$(TOP).sv)
TOP_SKIP_REASON := rtl/$(TOP).sv does not exist yet

# Parameter corners of the top, colon-separated -G settings
ELAB_CORNERS := \
  ITCM_KB=8:DTCM_KB=16:DTCM_BANKS=8:ICACHE_KB=4:IRQ_LINES=8 \
  ITCM_KB=64:DTCM_KB=64:DTCM_BANKS=16:ICACHE_KB=16:IRQ_LINES=64 \
  ITCM_KB=32:DTCM_KB=64:DTCM_BANKS=8:ICACHE_KB=4:IRQ_LINES=64 \
  ITCM_KB=8:DTCM_KB=16:DTCM_BANKS=16:ICACHE_KB=16:IRQ_LINES=8 \
  ITCM_KB=64:DTCM_KB=16:DTCM_BANKS=8:ICACHE_KB=16:IRQ_LINES=8 \
  CORES=2 \
  CORES=2:ITCM_KB=8:DTCM_KB=16:DTCM_BANKS=8:ICACHE_KB=4:IRQ_LINES=8 \
  CORES=2:ITCM_KB=64:DTCM_KB=64:DTCM_BANKS=16:ICACHE_KB=16:IRQ_LINES=64

# RAM shapes of those corners, DEPTHxWIDTH, elaborated on the macros
RAM_SHAPES := 512x22 1024x22 2048x22 4096x22 2048x39 8192x39 16384x39 512x39 1024x39 \
  128x38 256x38 512x38 128x40 512x36

.PHONY: all lint elab test clean check-tools
.PHONY: lint-verible lint-verilator lint-slang lint-chip elab-top elab-ram elab-reset
.PHONY: reset-order-netlist

all: lint elab test

check-tools:
	@for tool in $(REQUIRED_TOOLS); do \
	  command -v "$$tool" >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
	@test -d "$(SRAM_MODEL_DIR)" || { echo "missing SRAM models: $(SRAM_MODEL_DIR)" >&2; exit 1; }
	@echo "tools present: $(REQUIRED_TOOLS)"

# LINT
lint: lint-verible lint-verilator lint-slang lint-chip

lint-verible:
	$(VERIBLE_LINT) $(RTL_SOURCES)
	@for file in $(RTL_SOURCES); do \
	  $(VERIBLE_FORMAT) --verify "$$file" >/dev/null 2>&1 || \
	    { echo "not in Verible format: $$file" >&2; exit 1; }; \
	done
	@echo "verible: $(words $(RTL_SOURCES)) files lint clean and formatted"

lint-verilator:
	@for top in $(PRIM_TOPS); do \
	  echo "$(VERILATOR_LINT) -F $(PRIM_LIST) --top-module $$top"; \
	  $(VERILATOR_LINT) -F $(PRIM_LIST) --top-module $$top; \
	done
ifneq ($(TOP_SOURCE),)
	$(VERILATOR_LINT) -F $(TOP_LIST) --top-module $(TOP)
else
	@echo "SKIPPED: Verilator lint of $(TOP_LIST): $(TOP_SKIP_REASON)"
endif

lint-slang:
	$(SLANG) -Werror -q -F $(PRIM_LIST) $(addprefix --top ,$(PRIM_TOPS))
ifneq ($(TOP_SOURCE),)
	$(SLANG) -Werror -q -F $(TOP_LIST) --top $(TOP)
else
	@echo "SKIPPED: slang on $(TOP_LIST): $(TOP_SKIP_REASON)"
endif

lint-chip:
	@echo "chip-rule lint: $(PRIM_LIST), tops $(PRIM_TOPS)"
	@$(call chip_lint,$(PRIM_TOPS),$(PRIM_LIST))
	@echo "chip-rule lint: hii_clock_gate on the library cell"
	@$(CHIP_LINT_CELLS) --top hii_clock_gate -F $(PRIM_LIST)
ifneq ($(TOP_SOURCE),)
	@echo "chip-rule lint: $(TOP_LIST), top $(TOP), SRAM macros as black boxes"
	@$(call chip_lint,$(TOP),$(TOP_LIST),$(CHIP_LINT_MACROS))
else
	@echo "SKIPPED: chip-rule lint of $(TOP_LIST): $(TOP_SKIP_REASON)"
endif

# ELABORATION
elab: elab-ram elab-top elab-reset

elab-ram:
	@for shape in $(RAM_SHAPES); do \
	  depth=$${shape%x*}; width=$${shape#*x}; \
	  echo "RAM $$shape on SRAM macros: Verilator lint and chip-rule lint"; \
	  $(VERILATOR_LINT) $(SRAM_SIM_MODELS) -F $(PRIM_LIST) --top-module hii_sram_sp \
	    -GDEPTH=$$depth -GWIDTH=$$width; \
	  $(call chip_lint,hii_sram_sp,$(PRIM_LIST),$(CHIP_LINT_MACROS) \
	    -GDEPTH=$$depth -GWIDTH=$$width); \
	done

elab-top:
ifneq ($(TOP_SOURCE),)
	@for corner in $(ELAB_CORNERS); do \
	  params="-G$${corner//:/ -G}"; \
	  echo "$(TOP) $$params: Verilator lint and chip-rule lint"; \
	  $(VERILATOR_LINT) -F $(TOP_LIST) --top-module $(TOP) $$params; \
	  $(call chip_lint,$(TOP),$(TOP_LIST),$(CHIP_LINT_MACROS) $$params); \
	done
else
	@echo "SKIPPED: elaboration of $(TOP) at $(words $(ELAB_CORNERS)) corners: $(TOP_SKIP_REASON)"
endif

# RESET ORDER
# syn/reset_order.py checks that the early resets of the top reach no reset pin, that every SRAM
# enable pin is gated by the early reset and that the domain reset reaches none. elab-reset runs
# it on a Yosys elaboration of the top, by default and at each corner, with the SRAM macros as
# cells of their Liberty files. reset-order-netlist runs it on a gate netlist.
RESET_ORDER_DIR := $(BUILD)/reset_order
RESET_ORDER_NETLIST ?= $(SYNTH_DIR)/hii_dsp_top/hii_dsp_top.v
SRAM_SLOW_LIBS = $(sort $(wildcard \
  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib))
STDCELL_SLOW_LIB = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

elab-reset:
ifneq ($(TOP_SOURCE),)
	@test -n "$(SRAM_SLOW_LIBS)" || { echo "missing SRAM Liberty files" >&2; exit 1; }
	@mkdir -p $(RESET_ORDER_DIR)
	@for corner in default $(ELAB_CORNERS); do \
	  params=""; [ "$$corner" = default ] || params="-G $${corner//:/ -G }"; \
	  name=$${corner//[:=]/_}; json=$(RESET_ORDER_DIR)/$$name.json; \
	  echo "$(TOP) $$params: reset order on the elaborated RTL"; \
	  $(YOSYS) -q -l $(RESET_ORDER_DIR)/$$name.log -p "read_liberty -lib $(SRAM_SLOW_LIBS); \
	    read_slang -D SYNTHESIS -D HII_SRAM_MACRO -F $(TOP_LIST) --top $(TOP) $$params; \
	    hierarchy -top $(TOP); proc; flatten; opt_clean; write_json $$json" >/dev/null; \
	  python3 syn/reset_order.py $$json; \
	  rm -f $$json; \
	done
else
	@echo "SKIPPED: reset order of $(TOP): $(TOP_SKIP_REASON)"
endif

reset-order-netlist:
	@test -f $(RESET_ORDER_NETLIST) || { echo "missing netlist: $(RESET_ORDER_NETLIST)" >&2; exit 1; }
	@mkdir -p $(RESET_ORDER_DIR)
	@echo "reset order of $(RESET_ORDER_NETLIST)"
	@$(YOSYS) -q -l $(RESET_ORDER_DIR)/netlist.log -p "read_liberty -lib $(STDCELL_SLOW_LIB) \
	  $(SRAM_SLOW_LIBS); read_verilog $(RESET_ORDER_NETLIST); hierarchy -top $(TOP); flatten; \
	  write_json $(RESET_ORDER_DIR)/netlist.json" >/dev/null
	@python3 syn/reset_order.py $(RESET_ORDER_DIR)/netlist.json
	@rm -f $(RESET_ORDER_DIR)/netlist.json

# TESTS
# A test registers itself with one line in a file test.mk beside its testbench:
#   $(eval $(call unit_test,NAME,TOP_MODULE,VERILATOR_OPTIONS,RUN_ARGUMENTS))
# The last two are optional. The folder of test.mk holds files.f, read with -F.
# The test builds and runs in build/NAME/ as make test-NAME. It passes when it
# exits 0 and its last "N passed, N failed" line has passes and no failures.
# A failing test named in dv/known_issues.txt is reported as KNOWN.
# make test runs the tests TEST_JOBS at a time, logs their output in build/test.log and
# reports them in a fixed order. make coverage-NAME runs a unit test on a coverage build.
TESTS :=
UNIT_TESTS :=
SEED ?= 1
TEST_TIMEOUT ?= 900
TEST_JOBS ?= $(shell nproc)
TEST_RUN_ARGS = +verilator+seed+$(SEED) +verilator+rand+reset+2
COV_DIR := $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
COV_FILE = +verilator+coverage+file+$(COV_DATA)/

# Every Verilator build compiles through ccache, keyed by the compile command and the text of
# the source and of every header it reads, with its cache in the build folder so that CI
# needs no HOME. ccache copies
# objects out of its cache and never links them, so no later compile can change a cached
# object. The mutant copies of the tree share this cache (dv/mutants/mutate.py sets CCACHE_DIR).
# Each generated file compiles on its own, and functions are split, so that a mutant's copy
# recompiles only the files that its change touches and every core has a file to compile.
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_MAXSIZE ?= 20G
CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
CCACHE_NOHASHDIR := 1
export CCACHE_DIR CCACHE_MAXSIZE CCACHE_SLOPPINESS CCACHE_NOHASHDIR
export OBJCACHE := ccache
SIM_SPLIT := --output-groups 0 --output-split 20000 --output-split-cfuncs 4000

# A linked bench keeps its binary and generated code only. Its objects and precompiled
# headers are deleted, because ccache holds every object a rebuild needs and a CI run of
# some 45 builds would otherwise keep several GB of them on the disk.
trim_objects = find $(1) \( -name '*.o' -o -name '*.gch' \) -delete

# A bench whose run is short next to its build compiles its generated code without
# optimization, when it registers with QUICK_BUILD among its Verilator options.
UNIT_BUILD_OPTIONS := $(SIM_SPLIT)
QUICK_BUILD := -MAKEFLAGS OPT_FAST=-O0

# $(call unit_run,NAME,TOP_MODULE,VERILATOR_OPTIONS,RUN_ARGUMENTS,FOLDER,RESULT_NAME)
# builds and runs one unit bench in FOLDER and records its result. A failed build leaves
# no binary behind for a later run.
define unit_run
	@mkdir -p $(5)
	@rm -f $(5)/status $(5)/obj/V$(2)
	@echo "$(6): building and running, log in $(5)/test.log"
	@code=0; \
	{ $(VERILATOR_SIM) $(UNIT_BUILD_OPTIONS) $(3) -F $$(TEST_DIR)/files.f --top-module $(2) \
	    -Mdir $(5)/obj && $(call trim_objects,$(5)/obj) && \
	  timeout $(TEST_TIMEOUT) $(5)/obj/V$(2) $(TEST_RUN_ARGS) $(4); \
	} >$(5)/test.log 2>&1 || code=$$$$?; \
	dv/test_result.sh record $(1) $$$$code $(5)/test.log $(5)/status
endef

define unit_test
TESTS += $(1)
UNIT_TESTS += $(1)
.PHONY: test-$(1) coverage-$(1)
test-$(1) coverage-$(1): TEST_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
test-$(1):
$(call unit_run,$(1),$(2),$(3),$(4),$(BUILD)/$(1),test-$(1))
coverage-$(1):
	@mkdir -p $(COV_DATA)
$(call unit_run,$(1),$(2),$(3) $(VERILATOR_COVER_OPTIONS),$(4) $(COV_FILE)unit-$(1).dat,$(COV_DIR)/$(1),coverage-$(1))
endef

include $(sort $(wildcard dv/*/test.mk dv/*/*/test.mk))

# The benches that several tests wait for, and the program image of test-run and coverage-run,
# are built first and not remade after (-o), because make starts a goal that waits for a
# running prerequisite only after every later goal
TEST_BUILDS := tb-build tb-small-build tb-large-build tb-cluster-build test-iss \
  $(BUILD)/run/run_prog.img
test:
	@rm -f $(foreach test,$(TESTS),$(BUILD)/$(test)/status)
	@mkdir -p $(BUILD)
	@echo "running $(words $(TESTS)) tests, $(TEST_JOBS) at a time, output in $(BUILD)/test.log"
	@$(MAKE) --no-print-directory -k -j 4 $(TEST_BUILDS) >$(BUILD)/test.log 2>&1 || true
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) --output-sync=target \
	  $(addprefix -o ,$(TEST_BUILDS)) $(addprefix test-,$(TESTS)) >>$(BUILD)/test.log 2>&1 || true
	@dv/test_result.sh summary $(BUILD) $(TESTS)

# CI
# make ci runs the tests of make test and the runs of make coverage in one schedule of
# TEST_JOBS slots, then the coverage report, and sums up both. make starts a goal that waits
# for a prerequisite only after it has started every later goal, so the four top-level benches
# and the reference model are built first and are not remade after (-o). The proofs start
# beside the builds in a make of their own, CI_FORMAL_JOBS at a time, so that they end with
# the simulations rather than after them. That is half the cores, from one to four, because
# each proof must end within FORMAL_TIMEOUT while it shares the machine with the builds. The
# rest starts longest first, by the times of the last CI run: test-jtag-top, the other
# top-level tests and coverage runs, then the unit tests and their coverage runs.
CI_BUILDS := $(TEST_BUILDS) coverage-tb-build
CI_FIRST := test-jtag-top
CI_TOP := coverage-upset test-upset test-latency coverage-top test-top-cluster test-top \
  test-top-large test-top-small coverage-irq-random test-upset-double test-upset-reg \
  test-irq-random coverage-kernels test-upset-cache test-penalty test-cycles coverage-cycles \
  test-kernels test-adc
CI_JOBS = $(CI_FIRST) $(filter $(addprefix test-,$(TESTS)) $(addprefix coverage-,$(COV_RUNS)),$(CI_TOP)) \
  $(filter-out $(CI_FIRST) $(CI_TOP) test-formal test-iss,$(addprefix test-,$(TESTS))) \
  $(filter-out $(CI_TOP),$(addprefix coverage-,$(COV_RUNS)))
CI_FORMAL_JOBS ?= $(shell cores=$$(nproc); echo $$((cores < 2 ? 1 : cores > 8 ? 4 : cores / 2)))
.PHONY: ci
ci:
	@rm -f $(foreach test,$(TESTS),$(BUILD)/$(test)/status)
	@rm -rf $(COV_DATA) $(COV_DIR)/annotated $(COV_DIR)/report.txt
	@rm -f $(foreach run,$(COV_RUNS) report,$(COV_DIR)/$(run)/status)
	@mkdir -p $(BUILD) $(COV_DATA)
	@echo "running $(words $(TESTS)) tests and $(words $(COV_RUNS)) coverage runs, $(TEST_JOBS) at a time, output in $(BUILD)/test.log"
	@$(MAKE) --no-print-directory FORMAL_JOBS=$(CI_FORMAL_JOBS) test-formal \
	  >$(BUILD)/formal.log 2>&1 & \
	$(MAKE) --no-print-directory -k -j 5 $(CI_BUILDS) >$(BUILD)/test.log 2>&1; \
	$(MAKE) --no-print-directory -k -j $(TEST_JOBS) --output-sync=target \
	  $(addprefix -o ,$(CI_BUILDS)) $(CI_JOBS) >>$(BUILD)/test.log 2>&1 || true; \
	wait; \
	cat $(BUILD)/formal.log >>$(BUILD)/test.log
	@$(MAKE) --no-print-directory coverage-report || true
	@dv/test_result.sh summary $(BUILD) $(TESTS) $(addprefix coverage/,$(COV_RUNS) report)

clean:
	rm -rf $(BUILD)

# COVERAGE
# Line, branch and functional coverage of the CI runs: the top-level programs and random
# programs, the kernels and every unit test, each on a coverage build, and on the coverage
# build of the top-level bench the cycle programs, the CI seeds of random interrupt lines
# and a small upset subset. The data of every run is merged, annotated and summed up in
# $(COV_DIR)/report.txt.
.PHONY: coverage coverage-runs coverage-report coverage-cycles coverage-irq-random coverage-upset
COV_RUNS := top kernels cycles irq-random upset $(UNIT_TESTS)
# TCM and register upsets. The cache trials are left out, because the cache unit tests and
# programs already reach those lines.
COV_UPSET := --single 20 --double 10 --register 20

# The top-level programs run in the TEST_JOBS slots too. The report fails below 90 % of the
# line points or of the branches, on an uncovered item without its reason in
# dv/coverage/unreached.txt, on a section without points and on a line it cannot read.
COV_MIN_LINES := 90
COV_MIN_BRANCHES := 90
coverage: export RUN_JOBS ?= $(TEST_JOBS)
coverage:
	@rm -rf $(COV_DATA) $(COV_DIR)/annotated $(COV_DIR)/report.txt
	@rm -f $(foreach run,$(COV_RUNS) report,$(COV_DIR)/$(run)/status)
	@mkdir -p $(COV_DATA)
	@echo "coverage runs: $(COV_RUNS), output in $(COV_DIR)/runs.log"
	@$(MAKE) --no-print-directory -k -j 2 coverage-tb-build test-iss >$(COV_DIR)/runs.log 2>&1 || true
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) --output-sync=target \
	  -o coverage-tb-build -o test-iss coverage-runs >>$(COV_DIR)/runs.log 2>&1 || true
	@$(MAKE) --no-print-directory coverage-report
	@dv/test_result.sh summary $(COV_DIR) $(COV_RUNS) report

# Merges the data of the runs made, annotates the sources and checks the figures
coverage-report:
	@mkdir -p $(COV_DIR)/report
	@rm -f $(COV_DIR)/report/status
	@code=0; \
	{ $(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATA)/*.dat && \
	  $(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat && \
	  python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --status $(COV_DIR) \
	    --annotated $(COV_DIR)/annotated --out $(COV_DIR)/report.txt \
	    --min-lines $(COV_MIN_LINES) --min-branches $(COV_MIN_BRANCHES) $(COV_RUNS); \
	} >$(COV_DIR)/report/test.log 2>&1 || code=$$?; \
	grep -E '^(coverage:|[A-Za-z].* (PASS|FAIL) )' $(COV_DIR)/report/test.log || true; \
	dv/test_result.sh record report $$code $(COV_DIR)/report/test.log $(COV_DIR)/report/status

coverage-runs: $(addprefix coverage-,$(COV_RUNS))

# $(call cov_bench_run,NAME,COMMAND) runs COMMAND on the coverage build of the top-level
# bench and records its result as NAME. COMMAND runs the bench through cover_bench.sh, which
# gives every run its own coverage file.
define cov_bench_run
@mkdir -p $(COV_DIR)/$(1) $(COV_DATA)
@rm -f $(COV_DIR)/$(1)/status
@echo "coverage-$(1): running, log in $(COV_DIR)/$(1)/test.log"
@code=0; \
{ test -x $(COV_TB_BENCH) || { tail -n 30 $(COV_TB_DIR)/build.log; echo "no testbench binary"; false; } && \
  COVER_BENCH=$(COV_TB_BENCH) COVER_DATA=$(COV_DATA) COVER_NAME=$(1) $(2); \
} >$(COV_DIR)/$(1)/test.log 2>&1 || code=$$?; \
dv/test_result.sh record $(1) $$code $(COV_DIR)/$(1)/test.log $(COV_DIR)/$(1)/status
endef

# The programs of dv/cycles, each compared with the model; test-cycles checks their cycle counts
coverage-cycles: coverage-tb-build
	$(call cov_bench_run,cycles,dv/coverage/run_programs.sh dv/coverage/cover_bench.sh \
	  $(COV_DIR)/cycles dv/tests/cases/cycles/*.s -- $(TEST_RUN_ARGS))

coverage-irq-random: coverage-tb-build
	$(call cov_bench_run,irq-random,dv/latency/irq_random.sh dv/coverage/cover_bench.sh \
	  $(COV_DIR)/irq-random/runs $(IRQ_RANDOM_CI_SEEDS) $(IRQ_RANDOM_PACKETS) $(IRQ_RANDOM_RATE) \
	  $(TEST_RUN_ARGS))

coverage-upset: coverage-tb-build
	$(call cov_bench_run,upset,python3 dv/upset/campaign.py --seed $(UPSET_SEED) --jobs 1 \
	  --tb dv/coverage/cover_bench.sh --out $(COV_DIR)/upset/run $(COV_UPSET) $(TEST_RUN_ARGS))

# MUTANTS
# One-line deliberate test bugs from dv/mutants/table.csv, each applied to a copy of the tree.
# The copies run TEST_JOBS at a time on the compiler cache that make test has filled.
.PHONY: mutants
mutants:
	python3 dv/mutants/mutate.py --out $(BUILD)/mutants run --workers $(TEST_JOBS)
