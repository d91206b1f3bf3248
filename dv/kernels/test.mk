# Kernels: FIR, FFT and correlation on the top-level testbench, outputs compared with the
# NumPy integer models. Images, logs and the model-only bench go to build/kern/.
KERN_DIR := $(BUILD)/kern
KERN_ISS := $(KERN_DIR)/iss_obj/Vtest_iss
KERN_ISS_SOURCES := rtl/hii_pkg.sv dv/model/hii_iss.sv dv/model/test_iss.sv dv/tb/tb_image_pkg.sv \
  dv/model/files.f
TESTS += kernels

.PHONY: test-kernels kernels-model

$(KERN_ISS): $(KERN_ISS_SOURCES)
	@mkdir -p $(KERN_DIR)
	$(VERILATOR_SIM) -F dv/model/files.f --top-module test_iss -Mdir $(KERN_DIR)/iss_obj

# The reference model alone, while the design does not run
kernels-model: $(KERN_ISS)
	python3 dv/kernels/run_kernels.py --model-only --iss $(KERN_ISS) --out $(KERN_DIR)

# A testbench that did not build is passed as missing, so that no stale binary runs
test-kernels:
	@mkdir -p $(KERN_DIR) $(BUILD)/kernels
	@rm -f $(BUILD)/kernels/status
	@echo "test-kernels: building and running, log in $(KERN_DIR)/test.log"
	@code=0; \
	{ bench=$(TB_BENCH); \
	  $(MAKE) --no-print-directory tb || bench=not-built; \
	  $(MAKE) --no-print-directory $(KERN_ISS) && \
	  python3 dv/kernels/run_kernels.py --tb $$bench --iss $(KERN_ISS) --out $(KERN_DIR) \
	    $(TEST_RUN_ARGS) +seed=$(SEED); \
	} >$(KERN_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^[a-z0-9-]+ +(PASS|FAIL) ' $(KERN_DIR)/test.log || true; \
	dv/test_result.sh record kernels $$code $(KERN_DIR)/test.log $(BUILD)/kernels/status
