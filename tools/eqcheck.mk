# Equivalence of the synthesized netlists with eqcheck, included by tools.mk.
#
# make equiv proves each unit of EQCHECK_UNITS against its RTL. Each unit runs in
# build/equiv/UNIT/, with its inputs one folder below in in/, because eqcheck refuses inputs in
# its working folder and paths through links. The unit is synthesized first into syn/ of that
# folder, never into build/syn/, where make pnr, make synth or another job may synthesize the
# same unit at the same time. NETLIST_SYNTH=0 copies the netlist and stages of an earlier
# make synth-UNIT instead. Either way the stages are checked against the netlist before the
# proof, because stages of another run or cut short leave the hints without effect, and the
# proof then ends undecided with every register that synthesis dropped or joined unpaired.

EQCHECK       ?= eqcheck
NETLIST_SYNTH ?= 1
EQCHECK_DIR   := $(BUILD)/equiv
EQCHECK_UNITS ?= hii_dsp_top
EQCHECK_WALL  ?= 5400
EQCHECK_THREADS ?= $(SYNTH_THREADS)
EQCHECK_MODE  ?= replace

# The clocks of each unit, clk_i unless named here (none for a unit without a clock port). A
# unit with at most one clock runs with control_rule on. Both clocks of the top are listed, and
# its job runs with control_rule off, so pulses on clocks and resets and the crossings between
# the domains are not judged there.
EQCHECK_CLOCKS_hii_dsp_top ?= clk_i tck_i
EQCHECK_CLOCKS_hii_decode ?= none
eqcheck_clocks = $(or $(EQCHECK_CLOCKS_$(1)),clk_i)

comma := ,
empty :=
space := $(empty) $(empty)

# Names quoted for the job file, parted by commas
eqcheck_list = $(subst $(space),$(comma)$(space),$(foreach name,$(1),'$(name)'))

.PHONY: equiv equiv-routed equiv-routed-gates

# Where the netlist and stages of a unit are taken from, and how. The job's own synthesis is
# moved, so its stages are not kept twice.
eqcheck_source = $(if $(filter 1,$(NETLIST_SYNTH)),$(EQCHECK_DIR)/$(1)/syn/$(1),$(SYNTH_DIR)/$(1))
eqcheck_take = $(if $(filter 1,$(NETLIST_SYNTH)),mv,cp -r)

# $(call eqcheck_unit,UNIT)
define eqcheck_unit
.PHONY: equiv-$(1)
equiv-$(1): check-synth-inputs
	@rm -rf $(EQCHECK_DIR)/$(1)
	@mkdir -p $(EQCHECK_DIR)/$(1)/in
	$(if $(filter 1,$(NETLIST_SYNTH)),@$(MAKE) --no-print-directory synth-$(1) \
	  SYNTH_DIR=$(EQCHECK_DIR)/$(1)/syn)
	@test -f $(call eqcheck_source,$(1))/$(1).v || \
	  { echo "equiv-$(1): no netlist, run make synth-$(1) first" >&2; exit 1; }
	@test -d $(call eqcheck_source,$(1))/$(SYNTH_STAGES) || \
	  { echo "equiv-$(1): no stages in $(call eqcheck_source,$(1)), run make synth-$(1)" >&2; \
	    exit 1; }
	@$(call eqcheck_take) $(call eqcheck_source,$(1))/$(1).v $(EQCHECK_DIR)/$(1)/in/net.v
	@$(call eqcheck_take) $(call eqcheck_source,$(1))/$(SYNTH_STAGES) $(EQCHECK_DIR)/$(1)/in/stages
	@awk -v stages=$(EQCHECK_DIR)/$(1)/in/stages -f tools/stages_check.awk \
	  $(EQCHECK_DIR)/$(1)/in/stages/ladder.txt $(EQCHECK_DIR)/$(1)/in/net.v || \
	  { echo "equiv-$(1): FAILED, the stages do not belong to the netlist," \
	    "run make synth-$(1) again with nothing else synthesizing it" >&2; exit 1; }
	@echo "equiv-$(1): reference, log in $(EQCHECK_DIR)/$(1)/ref.log"
	@$(GATESYN) ref --top $(1) $(addprefix --lib ,$(SYNTH_STDCELL_LIB) $(SYNTH_SRAM_LIBS)) \
	  $(addprefix -D ,$(SYNTH_DEFINES)) -F $(SYNTH_LIST) \
	  --findings $(EQCHECK_DIR)/$(1)/in/findings.txt -o $(EQCHECK_DIR)/$(1)/in/ref.v \
	  >$(EQCHECK_DIR)/$(1)/ref.log 2>&1 || \
	  { tail -n 20 $(EQCHECK_DIR)/$(1)/ref.log >&2; echo "equiv-$(1): FAILED (reference)" >&2; \
	    exit 1; }
	@golden_x=free; \
	if grep -qE '^(x|undriven|full_case|parallel_case) ' $(EQCHECK_DIR)/$(1)/in/findings.txt; then \
	  golden_x=dont_care; \
	  echo "equiv-$(1): golden_x dont_care, the reference findings name x or parallel_case"; \
	fi; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(call eqcheck_list,$(abspath $(SYNTH_STDCELL_LIB) $(SYNTH_SRAM_LIBS)))]"; \
	  echo "mode: $(EQCHECK_MODE)"; \
	  echo "golden_x: $$$$golden_x"; \
	  echo "coarse_cells: true"; \
	  $(if $(filter none,$(call eqcheck_clocks,$(1))),,\
	    echo "clock: [$(call eqcheck_list,$(call eqcheck_clocks,$(1)))]";) \
	  echo "control_rule: $(if $(word 2,$(call eqcheck_clocks,$(1))),off,on)"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	  echo "threads: $(EQCHECK_THREADS)"; \
	  echo "budget_wall_s: $(EQCHECK_WALL)"; \
	} >$(EQCHECK_DIR)/$(1)/job.yaml
	@echo "equiv-$(1): proving, log in $(EQCHECK_DIR)/$(1)/eqcheck.log"
	@cd $(EQCHECK_DIR)/$(1) && code=0; \
	  EQCHECK_VERBOSE=1 $(EQCHECK) --config job.yaml >eqcheck.out 2>&1 || code=$$$$?; \
	  tail -n 5 eqcheck.out; \
	  grep -E '^ladder: [0-9]+ rungs' eqcheck.out | tail -n 1; \
	  python3 -c 'import json; print("hints:", json.load(open("report.json"))["hints"] or "none")' || \
	    true; \
	  echo "exit $$$$code" >status; \
	  if [ $$$$code -ne 0 ]; then echo "equiv-$(1): FAILED, exit $$$$code" >&2; exit 1; fi
	@echo "equiv-$(1): equivalent"
endef

$(foreach unit,$(sort $(SYNTH_UNITS) $(EQCHECK_UNITS)),$(eval $(call eqcheck_unit,$(unit))))

# Every unit is tried, and the target fails unless every job exits 0
equiv:
	@$(MAKE) --no-print-directory -k $(addprefix equiv-,$(EQCHECK_UNITS))

# ROUTED NETLIST
# make equiv-routed proves the routed netlist of the last make pnr equal to the synthesized
# netlist it was laid out from, register by register, and then proves that synthesized netlist
# equal to the RTL with equiv-hii_dsp_top. Both steps must pass. The flow writes the routed
# netlist without its fill and decap cells. The layout removes the registers that nothing reads
# (eliminate_dead_logic at the floorplan), which the strict mode leaves unpaired on the
# synthesized side.
EQCHECK_ROUTED_DIR  := $(EQCHECK_DIR)/routed
EQCHECK_ROUTED_WALL ?= 1800

equiv-routed: equiv-routed-gates
	@cmp -s $(PNR_RESULTS)/1_2_yosys.v $(SYNTH_DIR)/$(PNR_TOP)/$(PNR_TOP).v || \
	  { echo "equiv-routed: $(SYNTH_DIR)/$(PNR_TOP) is not the netlist of the layout, run make pnr" >&2; \
	    exit 1; }
	@$(MAKE) --no-print-directory equiv-$(PNR_TOP) NETLIST_SYNTH=0
	@echo "equiv-routed: equivalent to the RTL"

equiv-routed-gates:
	@for file in $(PNR_RESULTS)/1_2_yosys.v $(PNR_RESULTS)/6_final.v; do \
	  test -f $$file || { echo "equiv-routed: missing $$file, run make pnr" >&2; exit 1; }; \
	done
	@rm -rf $(EQCHECK_ROUTED_DIR)
	@mkdir -p $(EQCHECK_ROUTED_DIR)/in
	@cp $(PNR_RESULTS)/1_2_yosys.v $(EQCHECK_ROUTED_DIR)/in/synth.v
	@cp $(PNR_RESULTS)/6_final.v $(EQCHECK_ROUTED_DIR)/in/routed.v
	@{ echo "input_paths: ['in/synth.v', 'in/routed.v']"; \
	  echo "verilog_design1_top: '$(PNR_TOP)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP)'"; \
	  echo "liberty_files: [$(call eqcheck_list,$(abspath $(SYNTH_STDCELL_LIB) $(SYNTH_SRAM_LIBS)))]"; \
	  echo "registers: paired"; \
	  echo "mode: strict"; \
	  echo "clock: [$(call eqcheck_list,$(call eqcheck_clocks,$(PNR_TOP)))]"; \
	  echo "control_rule: on"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	  echo "threads: $(EQCHECK_THREADS)"; \
	  echo "budget_wall_s: $(EQCHECK_ROUTED_WALL)"; \
	} >$(EQCHECK_ROUTED_DIR)/job.yaml
	@echo "equiv-routed: routed against synthesized, log in $(EQCHECK_ROUTED_DIR)/eqcheck.log"
	@cd $(EQCHECK_ROUTED_DIR) && code=0; \
	  TMPDIR=/tmp $(EQCHECK) --config job.yaml >eqcheck.out 2>&1 || code=$$?; \
	  tail -n 5 eqcheck.out; \
	  echo "exit $$code" >status; \
	  if [ $$code -ne 0 ]; then echo "equiv-routed: FAILED, exit $$code" >&2; exit 1; fi
	@echo "equiv-routed: routed netlist equivalent to the synthesized one"
