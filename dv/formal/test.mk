# SymbiYosys proofs of the DTCM bank arbiter and its DMA and debug port, the repeat counters and
# the interlocks, and simulation runs of the same properties written as concurrent assertions
FORMAL_DIR := $(BUILD)/formal
FORMAL_SVA_DIR := $(BUILD)/formal-sva
FORMAL_SVA_BENCHES := arb dmem_stores dmem_reads dbg_stores dbg_reads hazard repeat restore restore_return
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

# $(call formal_sva_bench,NAME,FILE_LIST,TOP,PARAMETERS)
define formal_sva_bench
code=0; \
$(call formal_sva_run,dv/formal/$(2),$(3),$(4),$(FORMAL_SVA_DIR)/$(1).log) || code=$$?; \
echo $$code >$(FORMAL_SVA_DIR)/$(1).code
endef

formal-sva test-formal-sva:
	@mkdir -p $(FORMAL_SVA_DIR)
	@rm -f $(FORMAL_SVA_DIR)/status $(FORMAL_SVA_DIR)/*.code
	@echo "formal-sva: running, log in $(FORMAL_SVA_DIR)/test.log"
	@$(call formal_sva_bench,arb,files_arb.f,tb_sva_arb,)
	@$(call formal_sva_bench,dmem_stores,files_dmem.f,tb_sva_dmem,CORE_STORES=1)
	@$(call formal_sva_bench,dmem_reads,files_dmem.f,tb_sva_dmem,CORE_STORES=0)
	@$(call formal_sva_bench,dbg_stores,files_dbg.f,tb_sva_dbg,CORE_STORES=1)
	@$(call formal_sva_bench,dbg_reads,files_dbg.f,tb_sva_dbg,CORE_STORES=0)
	@$(call formal_sva_bench,hazard,files_hazard.f,tb_sva_hazard,)
	@$(call formal_sva_bench,repeat,files_repeat.f,tb_sva_repeat,)
	@$(call formal_sva_bench,restore,files_repeat.f,tb_sva_restore,RETURNS=0)
	@$(call formal_sva_bench,restore_return,files_repeat.f,tb_sva_restore,RETURNS=1)
	@code=0; \
	dv/formal/sva_results.sh $(FORMAL_SVA_DIR) $(FORMAL_SVA_BENCHES) \
	  >$(FORMAL_SVA_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^[a-z0-9_]+ +(PASS|FAIL|KNOWN|FIXED) ' $(FORMAL_SVA_DIR)/test.log || true; \
	dv/test_result.sh record formal-sva $$code $(FORMAL_SVA_DIR)/test.log $(FORMAL_SVA_DIR)/status
