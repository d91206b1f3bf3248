# Synthesis with gatesyn at the slow corner, included by tools.mk.

SYNTH_DIR     := $(BUILD)/syn
SYNTH_LIST    ?= rtl/hii_dsp_top.f
SYNTH_SDC     ?= syn/hii.sdc
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT  ?= medium
SYNTH_GOAL    ?= balanced
SYNTH_UNITS   ?= hii_du hii_agu hii_decode hii_iq hii_fetch hii_dmem hii_itcm hii_pfu hii_err_unit \
  hii_sys_slave hii_icache hii_axi_master hii_xmem hii_mpu hii_intc hii_dbg hii_hazard hii_core \
  hii_dsp_top

# LIBRARIES
# Slow corner, 1.08 V and 125 C. The standard cells come first, since the
# first library sets the units, and the SRAM macros last.
IHP_REF := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_STDCELL_LIB := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYNTH_SRAM_LIBS := $(sort $(wildcard \
  $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib))
SYNTH_LEFS := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef \
  $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef

# Arrays go onto the SRAM macros and the clock gate onto sg13g2_lgcp_1
SYNTH_DEFINES := HII_SRAM_MACRO HII_SYNTH_CELLS

# Stages of each build, which eqcheck reads as hints
SYNTH_STAGES ?= stages

SYNTH_WORDS = -list $(SYNTH_LIST) -sdc $(SYNTH_SDC) -threads $(SYNTH_THREADS) \
  -effort $(SYNTH_EFFORT) -goal $(SYNTH_GOAL) \
  -lib $(SYNTH_STDCELL_LIB) $(addprefix -lib ,$(SYNTH_SRAM_LIBS)) \
  $(addprefix -lef ,$(SYNTH_LEFS)) $(addprefix -define ,$(SYNTH_DEFINES))

.PHONY: synth synth-units synth-speed check-synth-inputs

check-synth-inputs:
	@for file in $(SYNTH_STDCELL_LIB) $(SYNTH_LEFS) $(SYNTH_LIST) $(SYNTH_SDC); do \
	  test -f "$$file" || { echo "missing synthesis input: $$file" >&2; exit 1; }; \
	done
	@$(if $(SYNTH_SRAM_LIBS),true,\
	  echo "missing SRAM Liberty files in $(IHP_REF)/sg13g2_sram/lib" >&2; exit 1)

# A unit starts from an empty folder, so no report of an earlier run is read
define synth_unit
.PHONY: synth-$(1)
synth-$(1): check-synth-inputs
	@rm -rf $(SYNTH_DIR)/$(1)
	@mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth-$(1): log in $(SYNTH_DIR)/$(1)/synth.log"
	@TMPDIR=/tmp $(GATESYN) tools/synth.tcl -top $(1) -out $(SYNTH_DIR)/$(1) $(SYNTH_WORDS) \
	  $(if $(SYNTH_STAGES),-stages $(SYNTH_DIR)/$(1)/$(SYNTH_STAGES)) \
	  >$(SYNTH_DIR)/$(1)/synth.log 2>&1 || \
	  { grep -E '^ERROR' $(SYNTH_DIR)/$(1)/synth.log | head -20 >&2; \
	    echo "synth-$(1): FAILED" >&2; exit 1; }
	@grep -E 'FLOW-04[0-2]' $(SYNTH_DIR)/$(1)/synth.log || true
	$(if $(filter hii_dsp_top,$(1)),@$(MAKE) --no-print-directory reset-order-netlist \
	  RESET_ORDER_NETLIST=$(SYNTH_DIR)/$(1)/$(1).v)
endef

$(foreach unit,$(SYNTH_UNITS),$(eval $(call synth_unit,$(unit))))

# The cluster build, the top with CORES = 2, in its own folder
.PHONY: synth-cluster
synth-cluster: check-synth-inputs
	@rm -rf $(SYNTH_DIR)/cluster
	@mkdir -p $(SYNTH_DIR)/cluster
	@echo "synth-cluster: log in $(SYNTH_DIR)/cluster/synth.log"
	@TMPDIR=/tmp $(GATESYN) tools/synth.tcl -top hii_dsp_top -parameter CORES=2 \
	  -out $(SYNTH_DIR)/cluster $(SYNTH_WORDS) \
	  $(if $(SYNTH_STAGES),-stages $(SYNTH_DIR)/cluster/$(SYNTH_STAGES)) \
	  >$(SYNTH_DIR)/cluster/synth.log 2>&1 || \
	  { grep -E '^ERROR' $(SYNTH_DIR)/cluster/synth.log | head -20 >&2; \
	    echo "synth-cluster: FAILED" >&2; exit 1; }
	@grep -E 'FLOW-04[0-2]' $(SYNTH_DIR)/cluster/synth.log || true
	@$(MAKE) --no-print-directory reset-order-netlist \
	  RESET_ORDER_NETLIST=$(SYNTH_DIR)/cluster/hii_dsp_top.v

synth-units:
	@$(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_UNITS))

# Every unit is tried, and the summary fails on a missing report or a missed clock
synth:
	@$(MAKE) --no-print-directory synth-units || true
	python3 syn/timing_report.py $(SYNTH_DIR) $(SYNTH_UNITS)

# The same units built for speed, which finds the shortest period of each
synth-speed:
	@$(MAKE) --no-print-directory synth SYNTH_GOAL=speed SYNTH_DIR=$(SYNTH_DIR)/speed
