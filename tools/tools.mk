# Simulator and synthesis commands

POPPY ?= poppy
GATESYN ?= gatesyn

# Second simulator, a subset of the regression on the small build from a random start state
ALT_SIM_CASES := dv/tests/cases/second_simulator.txt
ALT_SIM_RUN := $(POPPY) sim --timescale 1ns/1ps $(RTL_INCLUDES) $(TB_INCLUDES) -f $(RTL_LIST) \
	$(TB_SOURCES) $(MODEL_SOURCES) --top tb $(small_PARAMS) --seed {seed} \
	--two-state=random:{seed} --two-state-module scp_top +test={test} +seed={seed}
ALT_SIM_SUITES := --suite small-poppy $(ALT_SIM_CASES) "$(ALT_SIM_RUN)"

.PHONY: elab synth $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(BUILDS))

# Elaboration: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "== elab $* build"
	$(GATESYN) lint --top scp_top --rules chip --no-latches $(RTL_INCLUDES) -f $(RTL_LIST) \
		$($*_PARAMS)

# Synthesis of the whole design at the slow corner
synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	@mkdir -p $(BUILD_DIR)/synth/$*
	bash tools/synth.sh $(BUILD_DIR)/synth/$* $($*_PARAMS)
