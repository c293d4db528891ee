# Simulator and synthesis commands

POPPY ?= poppy
GATESYN ?= gatesyn

# Second simulator, a subset of the regression on the small build from a random start state
ALT_SIM_CASES := dv/tests/cases/second_simulator.txt
ALT_SIM_RUN := $(POPPY) sim --timescale 1ns/1ps $(RTL_INCLUDES) $(TB_INCLUDES) -f $(RTL_LIST) \
	$(TB_SOURCES) $(MODEL_SOURCES) --top tb $(small_PARAMS) --seed {seed} \
	--two-state=random:{seed} --two-state-module scp_top +test={test} +seed={seed}
ALT_SIM_SUITES := --suite small-second $(ALT_SIM_CASES) "$(ALT_SIM_RUN)"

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

# Gate-level simulation of the small build's synthesized netlist (make synth-small), with the
# platform's cell models and the RAM macros' models. The cells' specify blocks are left out, so
# the netlist runs without delays from an unknown start state. The netlist's module is renamed,
# so that dv/gls/scp_top.sv can stand in its place with the parameters the testbenches give.
GLS_NETLIST ?= $(BUILD_DIR)/synth/small/scp_top.v
GLS_DIR = $(BUILD_DIR)/gls
GLS_TEST ?= smoke
GLS_SEED ?= 1
GLS_BUDGET ?= 5400
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GLS_SOURCES = $(RTL_DIR)/pkg/scp_pkg.sv $(MACRO_MODELS) dv/gls/scp_top.sv $(GLS_DIR)/scp_top_netlist.v \
	$(CELL_MODELS)
GLS_SIM = $(POPPY) sim --timescale-override 1ns/1ps -nospecify $(RTL_INCLUDES) $(TB_INCLUDES) \
	+define+SCP_GATE_LEVEL

.PHONY: gls gls-reset gls-netlist

gls-netlist:
	@test -n "$$FLOW_HOME" || (echo "gls: FLOW_HOME is not set"; exit 1)
	@test -f $(GLS_NETLIST) || (echo "gls: no netlist at $(GLS_NETLIST), run make synth-small"; exit 1)
	@mkdir -p $(GLS_DIR)
	@grep -q "^module scp_top(" $(GLS_NETLIST) || (echo "gls: no module scp_top in $(GLS_NETLIST)"; exit 1)
	sed 's/^module scp_top(/module scp_top_netlist(/' $(GLS_NETLIST) > $(GLS_DIR)/scp_top_netlist.v

gls: gls-netlist
	@echo "== gls $(GLS_TEST) seed $(GLS_SEED) on $(GLS_NETLIST)"
	@status=0; timeout $(GLS_BUDGET) env time -f "%e %M" -o $(GLS_DIR)/$(GLS_TEST).time \
		$(GLS_SIM) $(GLS_SOURCES) $(filter-out $(COVER_SOURCES),$(TB_SOURCES)) $(MODEL_SOURCES) \
		--top tb $(small_PARAMS) --seed $(GLS_SEED) +test=$(GLS_TEST) +seed=$(GLS_SEED) \
		> $(GLS_DIR)/$(GLS_TEST).log 2>&1 || status=$$?; \
	grep -E "^(\[tb\]|scp_model|TEST|ERROR)" $(GLS_DIR)/$(GLS_TEST).log | tail -20; \
	awk '{ printf "gls: %.0f s, %.1f GB\n", $$1, $$2 / 1048576 }' $(GLS_DIR)/$(GLS_TEST).time 2>/dev/null; \
	if [ $$status -eq 124 ]; then echo "gls: stopped after $(GLS_BUDGET) s"; fi; \
	grep -q "^TEST PASSED" $(GLS_DIR)/$(GLS_TEST).log && [ $$status -eq 0 ] || \
		{ echo "gls: $(GLS_TEST) FAILED (exit $$status)"; exit 1; }

# Reset from x: the control outputs must be known at every edge in reset and after it
GLS_RESET_BUDGET ?= 1800
gls-reset: gls-netlist
	@echo "== gls-reset on $(GLS_NETLIST)"
	@status=0; timeout $(GLS_RESET_BUDGET) env time -f "%e %M" -o $(GLS_DIR)/reset_x.time \
		$(GLS_SIM) $(GLS_SOURCES) dv/tb/scp_tb_reset_x.sv --top scp_tb_reset_x $(small_PARAMS) \
		> $(GLS_DIR)/reset_x.log 2>&1 || status=$$?; \
	grep -E "^(\[reset_x\]|TEST|ERROR)" $(GLS_DIR)/reset_x.log | tail -30; \
	awk '{ printf "gls-reset: %.0f s, %.1f GB\n", $$1, $$2 / 1048576 }' $(GLS_DIR)/reset_x.time 2>/dev/null; \
	if [ $$status -eq 124 ]; then echo "gls-reset: stopped after $(GLS_RESET_BUDGET) s"; fi; \
	grep -q "^TEST PASSED" $(GLS_DIR)/reset_x.log && [ $$status -eq 0 ] || \
		{ echo "gls-reset: FAILED (exit $$status)"; exit 1; }
