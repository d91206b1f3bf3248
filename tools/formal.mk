# Formal tool commands, included by tools.mk.

SBY   ?= sby
POPPY ?= poppy

REQUIRED_TOOLS += $(SBY) $(POPPY)

# SymbiYosys proofs run FORMAL_JOBS at a time, and each fails when it has not finished
# within FORMAL_TIMEOUT seconds
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 1800

# $(call formal_sva_run,FILE_LIST,TOP,PARAMETERS,LOG[,SEED]) runs one bench of concurrent
# properties in Poppy, at SEED when it is given. Registers start at zero, because the data
# registers that are never reset would otherwise hold X, which some RTL assertions compare
# before the data is valid.
formal_sva_run = timeout $(FORMAL_TIMEOUT) $(POPPY) sim --x-initial 0 --seed $(or $(5),$(SEED)) -F $(1) \
  --top $(2) $(addprefix -G,$(3)) >$(4) 2>&1
