# SymbiYosys proofs of the DTCM bank arbiter and its DMA and debug port, the repeat counters,
# the interlocks and the cluster semaphores, and simulation runs of the same properties written
# as concurrent assertions
FORMAL_DIR := $(BUILD)/formal
FORMAL_SVA_DIR := $(BUILD)/formal-sva
FORMAL_SVA_BENCHES := arb dmem_stores dmem_reads dmem_cluster dmem_cluster_bound dbg_stores dbg_reads \
  hazard repeat restore restore_return restore_return_seed2 cluster
TESTS += formal formal-sva

.PHONY: formal test-formal formal-sva test-formal-sva

formal test-formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/status
	@echo "formal: running, log in $(FORMAL_DIR)/test.log"
	@code=0; \
	SBY=$(SBY) PROOF_JOBS=$(FORMAL_JOBS) PROOF_TIMEOUT=$(FORMAL_TIMEOUT) \
	  dv/formal/run_proofs.sh $(FORMAL_DIR) >$(FORMAL_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(FORMAL_DIR)/test.log || true; \
	dv/test_result.sh record formal $$code $(FORMAL_DIR)/test.log $(FORMAL_DIR)/status

# $(call formal_sva_bench,NAME,FILE_LIST,TOP,PARAMETERS[,SEED])
define formal_sva_bench
code=0; \
$(call formal_sva_run,dv/formal/$(2),$(3),$(4),$(FORMAL_SVA_DIR)/$(1).log,$(5)) || code=$$?; \
echo $$code >$(FORMAL_SVA_DIR)/$(1).code
endef

formal-sva test-formal-sva:
	@mkdir -p $(FORMAL_SVA_DIR)
	@rm -f $(FORMAL_SVA_DIR)/status $(FORMAL_SVA_DIR)/*.code
	@echo "formal-sva: running, log in $(FORMAL_SVA_DIR)/test.log"
	@$(call formal_sva_bench,arb,files_arb.f,tb_sva_arb,)
	@$(call formal_sva_bench,dmem_stores,files_dmem.f,tb_sva_dmem,CORE_STORES=1)
	@$(call formal_sva_bench,dmem_reads,files_dmem.f,tb_sva_dmem,CORE_STORES=0)
	@$(call formal_sva_bench,dmem_cluster,files_dmem_cluster.f,tb_sva_dmem_cluster,CHECK=0)
	@$(call formal_sva_bench,dmem_cluster_bound,files_dmem_cluster.f,tb_sva_dmem_cluster,CHECK=1)
	@$(call formal_sva_bench,dbg_stores,files_dbg.f,tb_sva_dbg,CORE_STORES=1)
	@$(call formal_sva_bench,dbg_reads,files_dbg.f,tb_sva_dbg,CORE_STORES=0)
	@$(call formal_sva_bench,hazard,files_hazard.f,tb_sva_hazard,)
	@$(call formal_sva_bench,repeat,files_repeat.f,tb_sva_repeat,)
	@$(call formal_sva_bench,restore,files_repeat.f,tb_sva_restore,RETURNS=0)
	@$(call formal_sva_bench,restore_return,files_repeat.f,tb_sva_restore,RETURNS=1)
	@$(call formal_sva_bench,restore_return_seed2,files_repeat.f,tb_sva_restore,RETURNS=1,2)
	@$(call formal_sva_bench,cluster,files_cluster.f,tb_sva_cluster,)
	@code=0; \
	dv/formal/sva_results.sh $(FORMAL_SVA_DIR) $(FORMAL_SVA_BENCHES) \
	  >$(FORMAL_SVA_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(FORMAL_SVA_DIR)/test.log || true; \
	dv/test_result.sh record formal-sva $$code $(FORMAL_SVA_DIR)/test.log $(FORMAL_SVA_DIR)/status

# Planted faults, each put into a copy of the RTL under $(FORMAL_PLANTED_DIR): a restart that
# keeps the speculative state, an interrupt take that drops the packets it leaves in place, a
# packet dispatched beside a committing ret that keeps the old cfct, and a mispredict that drops
# the repeat-state changes of a packet that W holds. Each must make at least one part of its
# proof fail on an assertion.
FORMAL_PLANTED_DIR := $(BUILD)/formal-planted

# $(call formal_planted,NAME,SED,PROOFS)
define formal_planted
tree=$(FORMAL_PLANTED_DIR)/$(1); rm -rf $$tree; mkdir -p $$tree/dv; \
cp -r rtl $$tree/; cp -r dv/formal $$tree/dv/; \
sed -i -e '$(2)' $$tree/rtl/hii_pfu.sv; \
if cmp -s rtl/hii_pfu.sv $$tree/rtl/hii_pfu.sv; then echo "$(1): fault not planted"; code=1; fi; \
SBY=$(SBY) PROOF_JOBS=$(FORMAL_JOBS) PROOF_TIMEOUT=$(FORMAL_TIMEOUT) \
  $$tree/dv/formal/run_proofs.sh $$tree/out $(3) >$$tree.log 2>&1 || true; \
grep -E '^[a-z0-9_]+ +(PASS|FAIL) ' $$tree.log | sed 's/^/$(1): /' || true; \
grep -q -E '^[a-z0-9_]+ +FAIL .*failed assertion' $$tree.log || { echo "$(1): not caught"; code=1; }
endef

.PHONY: formal-planted

formal-planted:
	@code=0; \
	$(call formal_planted,flush,s/spec_d = com_d;/spec_d = spec;/,restore_flush_0_13 restore_flush_14 restore_flush_15); \
	$(call formal_planted,entry,s/spec_d = merge(com_d.*keep_changed_held);/spec_d = com_d;/,restore_entry_0_10 restore_entry_11 restore_entry_12); \
	$(call formal_planted,return,s/(com_d.cfct & ~cand_side.changed.cfct)/(spec_d.cfct \& ~cand_side.changed.cfct)/,restore_return_0_10 restore_return_11 restore_return_12); \
	$(call formal_planted,held_w,s/w_pkt.valid \&\& hold_i\[StW\]/w_pkt.valid \&\& !w_pkt.valid/,restore_mispredict); \
	exit $$code

# The cluster DTCM's holds: no combinational path from one core's request ports into the other
# core's AC1 or W hold (yosys, flops cut)
DMEM_HOLDS_DIR := $(BUILD)/dmem-holds
TESTS += dmem-holds

.PHONY: test-dmem-holds

test-dmem-holds:
	@mkdir -p $(DMEM_HOLDS_DIR)
	@echo "test-dmem-holds: running, log in $(DMEM_HOLDS_DIR)/test.log"
	@code=0; \
	{ dv/formal/holds_dmem.sh $(DMEM_HOLDS_DIR) && echo "4 passed, 0 failed"; } \
	  >$(DMEM_HOLDS_DIR)/test.log 2>&1 || code=$$?; \
	dv/test_result.sh record dmem-holds $$code $(DMEM_HOLDS_DIR)/test.log $(DMEM_HOLDS_DIR)/status

# hii_dmem at CORES = 1 against the single-core unit, at both parameter ends (yosys), and the
# same run on a copy with one planted change, which must fail
DMEM_EQUIV_DIR := $(BUILD)/dmem-equiv

.PHONY: dmem-equiv

dmem-equiv:
	@rm -rf $(DMEM_EQUIV_DIR); mkdir -p $(DMEM_EQUIV_DIR)/planted
	dv/formal/equiv_dmem.sh $(DMEM_EQUIV_DIR)/default 32768 16
	dv/formal/equiv_dmem.sh $(DMEM_EQUIV_DIR)/small 8192 8
	@cp rtl/*.sv rtl/*.svh $(DMEM_EQUIV_DIR)/planted/
	@sed -i 's/!read_gate\[Core\] || read_hold ||/!read_gate[Core] ||/' $(DMEM_EQUIV_DIR)/planted/hii_dmem.sv
	@! cmp -s rtl/hii_dmem.sv $(DMEM_EQUIV_DIR)/planted/hii_dmem.sv || \
	  { echo "dmem-equiv: change not planted" >&2; exit 1; }
	@if dv/formal/equiv_dmem.sh $(DMEM_EQUIV_DIR)/planted-run 8192 8 $(DMEM_EQUIV_DIR)/planted; then \
	  echo "dmem-equiv: the planted change passed" >&2; exit 1; \
	else echo "dmem-equiv: the planted change fails, as it must"; fi
