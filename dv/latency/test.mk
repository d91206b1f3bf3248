# Interrupt latency from an irq_i rise to the dispatch of the handler's first packet from D,
# measured by the dispatch monitor on the top-level bench, also while W holds
LATENCY_DIR := $(BUILD)/latency
TESTS += latency

.PHONY: latency test-latency irq-random test-irq-random

latency test-latency: tb-build
	@mkdir -p $(LATENCY_DIR)
	@rm -f $(LATENCY_DIR)/status
	@echo "latency: running, log in $(LATENCY_DIR)/test.log"
	@code=0; \
	{ test -x $(TB_BENCH) || { tail -n 30 $(TB_DIR)/build.log; echo "no testbench binary"; false; } && \
	  python3 dv/latency/latency.py $(TB_BENCH) $(LATENCY_DIR)/runs $(TEST_RUN_ARGS); \
	} >$(LATENCY_DIR)/test.log 2>&1 || code=$$?; \
	grep -E '^([a-z_]+ +(PASS|FAIL) |worst|    )' $(LATENCY_DIR)/test.log || true; \
	dv/test_result.sh record latency $$code $(LATENCY_DIR)/test.log $(LATENCY_DIR)/status

# Random programs with random interrupt lines and the entry checker. test-irq-random runs the
# fixed seeds of CI, make irq-random [IRQ_RANDOM_SEEDS=N IRQ_RANDOM_PACKETS=M IRQ_RANDOM_RATE=R]
# more of them.
TESTS += irq-random
IRQ_RANDOM_DIR := $(BUILD)/irq-random
IRQ_RANDOM_CI_SEEDS := 8
IRQ_RANDOM_SEEDS ?= 100
IRQ_RANDOM_PACKETS ?= 300
IRQ_RANDOM_RATE ?= 20

# $(call irq_random_run,SEEDS)
define irq_random_run
@mkdir -p $(IRQ_RANDOM_DIR)
@rm -f $(IRQ_RANDOM_DIR)/status
@echo "irq-random: running, log in $(IRQ_RANDOM_DIR)/test.log"
@code=0; \
{ test -x $(TB_BENCH) || { tail -n 30 $(TB_DIR)/build.log; echo "no testbench binary"; false; } && \
  dv/latency/irq_random.sh $(TB_BENCH) $(IRQ_RANDOM_DIR) $(1) $(IRQ_RANDOM_PACKETS) \
    $(IRQ_RANDOM_RATE) $(TEST_RUN_ARGS); \
} >$(IRQ_RANDOM_DIR)/test.log 2>&1 || code=$$?; \
grep -E '^random_[0-9]+ +FAIL' $(IRQ_RANDOM_DIR)/test.log || true; \
dv/test_result.sh record irq-random $$code $(IRQ_RANDOM_DIR)/test.log $(IRQ_RANDOM_DIR)/status
endef

test-irq-random: tb-build
	$(call irq_random_run,$(IRQ_RANDOM_CI_SEEDS))

irq-random: tb-build
	$(call irq_random_run,$(IRQ_RANDOM_SEEDS))
