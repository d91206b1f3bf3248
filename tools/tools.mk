# Tool commands for lint, elaboration and simulation, included by the Makefile.

VERILATOR      ?= verilator
SLANG          ?= slang
VERIBLE_LINT   ?= verible-verilog-lint
VERIBLE_FORMAT ?= verible-verilog-format
GATESYN        ?= gatesyn
YOSYS          ?= yosys

REQUIRED_TOOLS := $(VERILATOR) $(SLANG) $(VERIBLE_LINT) $(VERIBLE_FORMAT) $(GATESYN) $(YOSYS)

# PDK
PDK_ROOT   ?= /opt/pdk
SRAM_MODEL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_MODEL_FILES := $(wildcard $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_*.v)
STDCELL_MODEL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
SRAM_MACROS := $(basename $(notdir $(filter-out %_core_behavioral.v %_core_behavioral_bm_bist.v,\
  $(SRAM_MODEL_FILES))))

# CHIP-RULE LINT
# $(call chip_lint,TOPS,FILE_LIST,OPTIONS) refuses latches, loops, undriven and
# multiply driven nets. The clock gate is the one latch and stays a black box.
CHIP_LINT = $(GATESYN) lint --rules chip --no-latches --blackbox hii_clock_gate
chip_lint = $(CHIP_LINT) $(addprefix --top ,$(1)) $(3) -F $(2)

# The macro models are trusted and kept as black boxes, as synthesis sees them
CHIP_LINT_MACROS = -D HII_SRAM_MACRO $(addprefix --ours ,$(SRAM_MODEL_FILES)) \
  $(addprefix --blackbox ,$(SRAM_MACROS))

# The clock gate on the IHP cell, which stays a black box
CHIP_LINT_CELLS = $(GATESYN) lint --rules chip --no-latches -D HII_SYNTH_CELLS \
  --ours $(STDCELL_MODEL_DIR)/sg13g2_udp.v --ours $(STDCELL_MODEL_DIR)/sg13g2_stdcell.v \
  --blackbox sg13g2_lgcp_1

# VERILATOR
VERILATOR_JOBS ?= $(shell nproc)
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall --quiet
VERILATOR_SIM = $(VERILATOR) --binary --timing --assert -j $(VERILATOR_JOBS) \
  --x-assign unique --x-initial unique

# COVERAGE
# Line and branch points, covergroups and cover properties, without toggle points. A
# coverage build keeps some combinational loops whole, which only costs speed.
VERILATOR_COVERAGE ?= verilator_coverage
VERILATOR_COVER_OPTIONS = --coverage-line --coverage-user -Wno-UNOPTFLAT

# The PDK's functional SRAM models, for simulation and lint of the macro build
SRAM_SIM_MODELS = tools/pdk_models.vlt -DHII_SRAM_MACRO -DFUNCTIONAL \
  -v $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  -v $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_core_behavioral.v -y $(SRAM_MODEL_DIR)
include tools/synth.mk
include tools/pnr.mk

include tools/formal.mk
include tools/eqcheck.mk
include tools/xstart.mk
include tools/gatesim.mk
