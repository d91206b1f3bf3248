# Layout with laypnr under the stock OpenROAD-flow-scripts, included by tools.mk.

FLOW_HOME    ?= /opt/orfs/flow
LAYPNR       ?= /usr/local/bin/laypnr
PNR_CORES    ?= 4
PNR_THREADS  ?= 4
PNR_TOP      ?= hii_dsp_top
PNR_CONFIG   ?= syn/pnr/config.mk
PNR_DIR      := $(abspath $(BUILD)/pnr)
PNR_NETLIST  ?= $(abspath $(SYNTH_DIR)/$(PNR_TOP)/$(PNR_TOP).v)
PNR_RESULTS  := $(PNR_DIR)/results/ihp-sg13g2/$(PNR_TOP)/base
PNR_REPORTS  := $(PNR_DIR)/reports/ihp-sg13g2/$(PNR_TOP)/base
PNR_LOGS     := $(PNR_DIR)/logs/ihp-sg13g2/$(PNR_TOP)/base

# The flow would synthesize again unless make is told that the netlist and its
# constraints are up to date
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(PNR_DIR) \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) HII_NETLIST=$(PNR_NETLIST) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-flow pnr-report

pnr:
	@$(MAKE) --no-print-directory synth-$(PNR_TOP) SYNTH_THREADS=$(PNR_THREADS)
	@$(MAKE) --no-print-directory pnr-flow

# Every run starts from an empty folder, so no report of an earlier run is read
pnr-flow:
	@test -f $(PNR_NETLIST) || { echo "missing netlist: $(PNR_NETLIST)" >&2; exit 1; }
	@test -x $(LAYPNR) || { echo "missing tool: $(LAYPNR)" >&2; exit 1; }
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp syn/pnr/hii_pnr.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr-flow: log in $(PNR_DIR)/flow.log"
	@$(PNR_FLOW) finish >$(PNR_DIR)/flow.log 2>&1 || \
	  { tail -30 $(PNR_DIR)/flow.log >&2; echo "pnr-flow: FAILED" >&2; exit 1; }
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	python3 syn/pnr_report.py $(PNR_REPORTS) $(PNR_LOGS)
