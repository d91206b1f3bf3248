# Gate-level simulation of the synthesized hii_dsp_top under the top-level testbench in Poppy,
# outside CI, included by tools.mk: make gate-sim [NETLIST_SYNTH=0].
#
# The netlist comes from make synth-hii_dsp_top, the standard cells from the PDK's models with
# their specify blocks off, and the SRAM macros from the PDK's functional models. The bench is
# built with TB_GATE, which leaves out the upset injection and the functional coverage, since
# both read signals inside the RTL, and reaches the TCM words through the macro models. The run
# scripts of dv/ take build/gate/Vtb_top as the testbench binary; it compiles and runs the bench
# in one call.

GATE_DIR      := $(BUILD)/gate
GATE_NETLIST  := $(SYNTH_DIR)/hii_dsp_top/hii_dsp_top.v
GATE_BENCH    := $(GATE_DIR)/Vtb_top
GATE_TIMEOUT  ?= 3600
GATE_JOBS     ?= 2
GATE_CASES    ?= irq_nest_priority irq_idle_enter dma_read dma_itcm
GATE_JTAG_CASES ?= jtag_reset jtag_dma
GATE_RANDOM_SEEDS ?= 3
GATE_RANDOM_EXT_SEEDS ?= 1
GATE_RANDOM_PACKETS ?= 300

GATE_WORDS = --timescale 1ns/1ps -nospecify -DTB_GATE \
  -DHII_SRAM_MACRO -DFUNCTIONAL -v $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  -v $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_core_behavioral.v -y $(SRAM_MODEL_DIR) +libext+.v \
  -v $(STDCELL_MODEL_DIR)/sg13g2_udp.v -v $(STDCELL_MODEL_DIR)/sg13g2_stdcell.v \
  $(abspath $(GATE_NETLIST)) -F $(abspath dv/gate/files.f) --top tb_top

.PHONY: gate-sim gate-bench

gate-bench: $(if $(filter 1,$(NETLIST_SYNTH)),synth-hii_dsp_top)
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST)" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)
	@printf '#!/usr/bin/env bash\nexec %s sim %s "$$@"\n' '$(POPPY)' '$(GATE_WORDS)' \
	  >$(GATE_BENCH)
	@chmod +x $(GATE_BENCH)

# The kernels, the listed programs, random programs and the listed JTAG programs. Every step
# runs, and the target fails if any of them fails.
gate-sim: gate-bench test-iss
	@code=0; \
	export RUN_TIMEOUT=$(GATE_TIMEOUT) RUN_JOBS=$(GATE_JOBS); \
	echo "gate-sim: kernels, log in $(GATE_DIR)/kern/test.log"; \
	mkdir -p $(GATE_DIR)/kern; \
	python3 dv/kernels/run_kernels.py --tb $(GATE_BENCH) --iss $(KERN_ISS) --out $(GATE_DIR)/kern \
	  $(TEST_RUN_ARGS) +seed=$(SEED) >$(GATE_DIR)/kern/test.log 2>&1 || code=1; \
	grep -E '^[a-z0-9-]+ +(PASS|FAIL) ' $(GATE_DIR)/kern/test.log || true; \
	for name in $(GATE_CASES); do \
	  CASES=$$name RANDOM_SEEDS=0 RANDOM_EXT_SEEDS=0 \
	    dv/tb/run_top.sh $(GATE_BENCH) $(GATE_DIR)/cases $(TEST_RUN_ARGS) \
	    >$(GATE_DIR)/$$name.log 2>&1 || code=1; \
	  grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(GATE_DIR)/$$name.log || true; \
	done; \
	echo "gate-sim: random programs, log in $(GATE_DIR)/random.log"; \
	CASES=load_store RANDOM_SEEDS=$(GATE_RANDOM_SEEDS) RANDOM_EXT_SEEDS=$(GATE_RANDOM_EXT_SEEDS) \
	  RANDOM_PACKETS=$(GATE_RANDOM_PACKETS) \
	  dv/tb/run_top.sh $(GATE_BENCH) $(GATE_DIR)/random $(TEST_RUN_ARGS) \
	  >$(GATE_DIR)/random.log 2>&1 || code=1; \
	grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(GATE_DIR)/random.log || true; \
	for name in $(GATE_JTAG_CASES); do \
	  CASES=$$name RANDOM_SEEDS=0 dv/jtag/run_jtag.sh $(GATE_BENCH) $(GATE_DIR)/jtag \
	    $(TEST_RUN_ARGS) >$(GATE_DIR)/$$name.log 2>&1 || code=1; \
	  grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(GATE_DIR)/$$name.log || true; \
	done; \
	if [ $$code -ne 0 ]; then echo "gate-sim: FAILED"; exit 1; fi; \
	echo "gate-sim: passed"
