# Soft-error upsets in the TCM models and register files during kernel and random runs, and in
# the instruction cache's tag and data RAMs during runs from external program memory.
# make upset runs the full campaign outside CI. The CI tests run fixed-seed subsets: every
# TCM and register class with the mac2 coefficient case, then TCM double-bit upsets, register
# upsets with the directed register cases, and cache upsets alone.
# Reports and the logs of missed upsets go to $(BUILD)/upset*/.
UPSET_DIR := $(BUILD)/upset
UPSET_SEED ?= 1
UPSET_JOBS ?= $(shell nproc)
UPSET_SINGLE ?= 10000
UPSET_DOUBLE ?= 1000
UPSET_UNREAD ?= 100
UPSET_REGISTER ?= 1000
UPSET_CACHE ?= 2000
UPSET_CACHE_DOUBLE ?= 500
UPSET_CAMPAIGN = python3 dv/upset/campaign.py --seed $(UPSET_SEED) --jobs $(UPSET_JOBS)
TESTS += upset upset-double upset-reg upset-cache

.PHONY: upset test-upset test-upset-double test-upset-reg test-upset-cache

upset: tb-build
	@mkdir -p $(UPSET_DIR)
	bench=$(TB_BENCH); test -x $$bench || bench=not-built; \
	$(UPSET_CAMPAIGN) --tb $$bench --out $(UPSET_DIR) --directed --register-cases --single $(UPSET_SINGLE) \
	  --double $(UPSET_DOUBLE) --unread $(UPSET_UNREAD) --register $(UPSET_REGISTER) \
	  --cache $(UPSET_CACHE) --cache-double $(UPSET_CACHE_DOUBLE) \
	  $(TEST_RUN_ARGS) 2>&1 | tee $(UPSET_DIR)/campaign.log

# $(call upset_test,NAME,CAMPAIGN_OPTIONS) runs one subset as test-NAME in $(BUILD)/NAME/
define upset_test
.PHONY: test-$(1)
test-$(1): tb-build
	@mkdir -p $(BUILD)/$(1)
	@rm -f $(BUILD)/$(1)/status
	@echo "test-$(1): running, log in $(BUILD)/$(1)/test.log"
	@code=0; \
	{ bench=$(TB_BENCH); \
	  test -x $$$$bench || bench=not-built; \
	  $(UPSET_CAMPAIGN) --tb $$$$bench --out $(BUILD)/$(1)/run $(2) $(TEST_RUN_ARGS); \
	} >$(BUILD)/$(1)/test.log 2>&1 || code=$$$$?; \
	grep -E '^(mac2-coefficient|adop-|window-|route-|MISS|single-bit|double-bit|register|error unit|campaign not run)' $(BUILD)/$(1)/test.log || true; \
	dv/test_result.sh record $(1) $$$$code $(BUILD)/$(1)/test.log $(BUILD)/$(1)/status
endef

$(eval $(call upset_test,upset,--directed --single 200 --double 30 --register 30 --unread 2))
$(eval $(call upset_test,upset-double,--double 100))
$(eval $(call upset_test,upset-reg,--register-cases --register 50))
$(eval $(call upset_test,upset-cache,--cache 60 --cache-double 30))
