# Simulator and synthesis commands

POPPY ?= poppy
GATESYN ?= gatesyn

# Second simulator, a subset of the regression on the small build from a random start state
ALT_SIM_CASES := dv/tests/cases/second_simulator.txt
ALT_SIM_RUN := $(POPPY) sim --timescale 1ns/1ps $(RTL_INCLUDES) $(TB_INCLUDES) -f $(RTL_LIST) \
	$(TB_SOURCES) $(MODEL_SOURCES) --top tb $(small_PARAMS) --seed {seed} \
	--two-state=random:{seed} --two-state-module scp_top +test={test} +seed={seed}
ALT_SIM_SUITES := --suite small-poppy $(ALT_SIM_CASES) "$(ALT_SIM_RUN)"

.PHONY: elab $(addprefix elab-,$(BUILDS))

# Elaboration: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

# The RAM macros are read from their simulation models and kept as black boxes
MACRO_SOURCES := $(filter-out $(shell cat $(RTL_LIST) 2>/dev/null),\
	$(wildcard $(RTL_DIR)/common/macros/*.sv))
MACRO_NAMES := $(basename $(notdir $(wildcard $(RTL_DIR)/common/macros/fake*.sv)))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "== elab $* build"
	$(GATESYN) lint --top scp_top --rules chip --no-latches $(RTL_INCLUDES) -f $(RTL_LIST) \
		$(MACRO_SOURCES) $(addprefix --blackbox ,$(MACRO_NAMES)) $($*_PARAMS)

# Synthesis of the whole design and layout of one unit
include tools/flow.mk

# Equivalence proofs of the mutant rows listed in dv/mutants/equivalent.txt
EQUIV_LIST := dv/mutants/equivalent.txt
EQUIV_DIR = $(abspath $(BUILD_DIR))/equiv

.PHONY: mutants-equiv
mutants-equiv:
	@test -n "$$FLOW_HOME" || (echo "mutants-equiv: FLOW_HOME is not set"; exit 1)
	@failed=0; index=0; \
	while read -r row top params; do \
		case "$$row" in ''|\#*) continue;; esac; \
		index=$$((index + 1)); \
		bash tools/equiv_row.sh $$row $$top $(EQUIV_DIR)/$$index-$$row-$$top $$params || failed=1; \
	done < $(EQUIV_LIST); \
	if [ $$failed -ne 0 ]; then echo "mutants-equiv: a proof failed or did not finish"; exit 1; fi; \
	echo "mutants-equiv: every row proved equivalent"
