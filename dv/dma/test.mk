# ADC stream: the correlation firmware on every block that the ADC model streams into the DTCM
# through the slave port, each block's output compared bit-exact with the NumPy model.
ADC_DIR := $(BUILD)/adc
ADC_SEEDS ?= 1
ADC_BLOCKS ?= 6
TESTS += adc

.PHONY: test-adc adc-long

# The top-level bench also compiles the DMA cases of this folder
$(BUILD)/tb/obj/Vtb_top: $(wildcard dv/dma/*.sv)

# A testbench that did not build is passed as missing, so that no stale binary runs
test-adc: tb-build
	@mkdir -p $(ADC_DIR)
	@rm -f $(ADC_DIR)/status
	@echo "test-adc: running, log in $(ADC_DIR)/test.log"
	@code=0; \
	{ bench=$(TB_BENCH); \
	  test -x $$bench || bench=not-built; \
	  python3 dv/dma/adc_stream.py --tb $$bench --out $(ADC_DIR) --seeds $(ADC_SEEDS) \
	    --blocks $(ADC_BLOCKS) $(TEST_RUN_ARGS); \
	} >$(ADC_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^adc-(seed-[0-9]+|build) +(PASS|FAIL) ' $(ADC_DIR)/test.log || true; \
	dv/test_result.sh record adc $$code $(ADC_DIR)/test.log $(ADC_DIR)/status

# More seeds and blocks than CI runs: make adc-long [LONG_ADC_SEEDS=N LONG_ADC_BLOCKS=M]
LONG_ADC_SEEDS ?= 8
LONG_ADC_BLOCKS ?= 64
adc-long: tb
	python3 dv/dma/adc_stream.py --tb $(TB_BENCH) --out $(BUILD)/adc-long --seeds $(LONG_ADC_SEEDS) \
	  --blocks $(LONG_ADC_BLOCKS) $(TEST_RUN_ARGS)
