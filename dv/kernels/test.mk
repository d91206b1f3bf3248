# Kernels: FIR, FFT and correlation on the top-level testbench, outputs compared with the
# NumPy integer models. Images, logs and the model runs go to build/kern/. The model-only
# bench is the one that test-iss builds and checks.
KERN_DIR := $(BUILD)/kern
KERN_ISS := $(BUILD)/iss/obj/Vtest_iss
TESTS += kernels

.PHONY: test-kernels kernels-model coverage-kernels

# The reference model alone, while the design does not run
kernels-model: test-iss
	python3 dv/kernels/run_kernels.py --model-only --iss $(KERN_ISS) --out $(KERN_DIR)

# $(call kernel_run,BENCH,BUILD_LOG,OUT_DIR,STATUS,OPTIONS)
# A testbench or model that did not build is passed as missing, so that no stale binary runs.
define kernel_run
@mkdir -p $(3) $(dir $(4))
@rm -f $(4)
@code=0; \
{ test -x $(1) || tail -n 30 $(2); \
  python3 dv/kernels/run_kernels.py --tb $(1) --iss $(KERN_ISS) --out $(3) $(5) \
    $(TEST_RUN_ARGS) +seed=$(SEED); \
} >$(3)/test.log 2>&1 || code=$$?; \
grep -E '^[a-z0-9-]+ +(PASS|FAIL) ' $(3)/test.log || true; \
dv/test_result.sh record kernels $$code $(3)/test.log $(4)
endef

test-kernels: tb-build test-iss
	@echo "test-kernels: running, log in $(KERN_DIR)/test.log"
	$(call kernel_run,$(TB_BENCH),$(TB_DIR)/build.log,$(KERN_DIR),$(BUILD)/kernels/status)

coverage-kernels: coverage-tb-build test-iss
	@mkdir -p $(COV_DATA)
	$(call kernel_run,$(COV_TB_BENCH),$(COV_TB_DIR)/build.log,$(COV_DIR)/kern,$(COV_DIR)/kernels/status,--coverage $(COV_DATA))
