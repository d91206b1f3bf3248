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
  ITCM_KB=64:DTCM_KB=16:DTCM_BANKS=8:ICACHE_KB=16:IRQ_LINES=8

# RAM shapes of those corners, DEPTHxWIDTH, elaborated on the macros
RAM_SHAPES := 512x22 1024x22 2048x22 4096x22 2048x39 8192x39 16384x39 512x39 1024x39 \
  128x38 256x38 512x38

.PHONY: all lint elab test clean check-tools
.PHONY: lint-verible lint-verilator lint-slang lint-chip elab-top elab-ram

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
elab: elab-ram elab-top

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

# TESTS
# A test registers itself with one line in a file test.mk beside its testbench:
#   $(eval $(call unit_test,NAME,TOP_MODULE,VERILATOR_OPTIONS,RUN_ARGUMENTS))
# The last two are optional. The folder of test.mk holds files.f, read with -F.
# The test builds and runs in build/NAME/ as make test-NAME. It passes when it
# exits 0 and its last "N passed, N failed" line has passes and no failures.
# A failing test named in dv/known_issues.txt is reported as KNOWN.
TESTS :=
SEED ?= 1
TEST_TIMEOUT ?= 900
TEST_RUN_ARGS = +verilator+seed+$(SEED) +verilator+rand+reset+2

define unit_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): TEST_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
test-$(1):
	@mkdir -p $(BUILD)/$(1)
	@rm -f $(BUILD)/$(1)/status
	@echo "test-$(1): building and running, log in $(BUILD)/$(1)/test.log"
	@code=0; \
	{ $(VERILATOR_SIM) $(3) -F $$(TEST_DIR)/files.f --top-module $(2) -Mdir $(BUILD)/$(1)/obj && \
	  timeout $(TEST_TIMEOUT) $(BUILD)/$(1)/obj/V$(2) $(TEST_RUN_ARGS) $(4); \
	} >$(BUILD)/$(1)/test.log 2>&1 || code=$$$$?; \
	dv/test_result.sh record $(1) $$$$code $(BUILD)/$(1)/test.log $(BUILD)/$(1)/status
endef

include $(sort $(wildcard dv/*/test.mk dv/*/*/test.mk))

test:
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(TESTS)) || true
	@dv/test_result.sh summary $(BUILD) $(TESTS)

clean:
	rm -rf $(BUILD)

# MUTANTS
# One-line deliberate test bugs from dv/mutants/table.csv, each applied to a copy of the tree
.PHONY: mutants
mutants:
	python3 dv/mutants/mutate.py run
