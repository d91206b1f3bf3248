# Start from unknown values in Poppy, four-state, included by tools.mk.
#
# make x-start runs dv/xstart on the RTL (SRAMs on the PDK's macro models) and on the netlist of
# make synth-hii_dsp_top (standard cells on the PDK's models, specify blocks off). Every flop and
# SRAM word starts unknown. The bench resets, lets the cache sweep run, runs dv/xstart/x_start.s
# and fails on an unknown value at a port, a macro control pin or a clock gate enable, and in the
# netlist on an unknown value in a reset flop outside dv/xstart/data_registers.txt. Poppy also
# fails the run on any failed assertion of the RTL. NETLIST_SYNTH=0 takes the netlist of an
# earlier synthesis.

POPPY        ?= poppy
XSTART_DIR   := $(BUILD)/xstart
XSTART_IMAGE := $(XSTART_DIR)/x_start.img
XSTART_NETLIST := $(SYNTH_DIR)/hii_dsp_top/hii_dsp_top.v
XSTART_TIMEOUT ?= 1800

XSTART_SRAM = -DHII_SRAM_MACRO -DFUNCTIONAL \
  -v $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  -v $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_core_behavioral.v -y $(SRAM_MODEL_DIR) +libext+.v
XSTART_CELLS = -nospecify -v $(STDCELL_MODEL_DIR)/sg13g2_udp.v \
  -v $(STDCELL_MODEL_DIR)/sg13g2_stdcell.v
XSTART_RUN = --timescale 1ns/1ps --top tb_xstart +prog=$(XSTART_IMAGE) \
  +data_registers=dv/xstart/data_registers.txt

.PHONY: x-start x-start-rtl x-start-gate x-start-image

x-start-image:
	@mkdir -p $(XSTART_DIR)
	@python3 dv/asm/hiias.py dv/xstart/x_start.s -o $(XSTART_IMAGE) -l $(XSTART_DIR)/x_start.lst \
	  >$(XSTART_DIR)/asm.log 2>&1 || { cat $(XSTART_DIR)/asm.log; exit 1; }

# $(call xstart_run,NAME,WORDS)
define xstart_run
	@mkdir -p $(XSTART_DIR)/$(1)
	@echo "x-start-$(1): running, log in $(XSTART_DIR)/$(1)/run.log"
	@code=0; \
	timeout $(XSTART_TIMEOUT) $(POPPY) sim $(2) $(XSTART_RUN) >$(XSTART_DIR)/$(1)/run.log 2>&1 || \
	  code=$$?; \
	grep -E '^(X |PASS|FAIL|[0-9]+ (cycles|reset|unreset))' $(XSTART_DIR)/$(1)/run.log | head -40; \
	grep -oE 'assertion [A-Za-z0-9_]+ failed' $(XSTART_DIR)/$(1)/run.log | sort | uniq -c || true; \
	if [ $$code -ne 0 ]; then echo "x-start-$(1): FAILED, exit $$code"; exit 1; fi; \
	grep -q '^PASS' $(XSTART_DIR)/$(1)/run.log || { echo "x-start-$(1): FAILED, no verdict"; exit 1; }
	@echo "x-start-$(1): passed"
endef

x-start-rtl: x-start-image
	$(call xstart_run,rtl,$(XSTART_SRAM) -F dv/xstart/files.f)

x-start-gate: x-start-image $(if $(filter 1,$(NETLIST_SYNTH)),synth-hii_dsp_top)
	@test -f $(XSTART_NETLIST) || { echo "no netlist $(XSTART_NETLIST)" >&2; exit 1; }
	$(call xstart_run,gate,-DTB_GATE $(XSTART_SRAM) $(XSTART_CELLS) $(XSTART_NETLIST) \
	  -F dv/xstart/gate.f)

# Both runs are made, and the target fails if either fails
x-start:
	@$(MAKE) --no-print-directory -k x-start-rtl x-start-gate
