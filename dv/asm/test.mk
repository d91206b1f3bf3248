# Assembler self-tests, which also assemble every directed program, and the check that the
# committed penalty and nested loop programs are what their generators write
TESTS += asm
.PHONY: test-asm
test-asm:
	@mkdir -p $(BUILD)/asm
	@rm -f $(BUILD)/asm/status
	@echo "test-asm: running dv/asm/test_hiias.py, log in $(BUILD)/asm/test.log"
	@code=0; \
	{ python3 dv/tb/penalty_cases.py --check && python3 dv/cycles/nested_loops.py --check && \
	  python3 dv/asm/test_hiias.py; } \
	  >$(BUILD)/asm/test.log 2>&1 || code=$$?; \
	dv/test_result.sh record asm $$code $(BUILD)/asm/test.log $(BUILD)/asm/status
