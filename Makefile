# Scorpius-CABAC build and regression

BUILD_DIR ?= build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
COVERAGE ?= 0
PYTHON ?= python3

# A copy of rtl/ elsewhere (RTL_DIR) is built through a rewritten file list
RTL_DIR ?= rtl
ifeq ($(RTL_DIR),rtl)
RTL_LIST := rtl/scp.f
else
RTL_LIST := $(BUILD_DIR)/scp.f
endif
RTL_INCLUDES := -I$(RTL_DIR)/common
RTL_SOURCES := $(shell find $(RTL_DIR) -name '*.sv' -o -name '*.svh' -o -name '*.f')

TB_INCLUDES := -Idv/tb -Idv/model
COVER_SOURCES := dv/tb/scp_tb_cover_top.sv dv/tb/scp_tb_cover_enc.sv dv/tb/scp_tb_cover_cap.sv \
	dv/tb/scp_tb_cover_dec.sv dv/tb/scp_tb_cover_dma.sv dv/tb/scp_tb_cover_regs.sv \
	dv/tb/scp_tb_cover_ts.sv dv/tb/scp_tb_cover_parse.sv dv/tb/scp_tb_cover_lossless.sv \
	dv/tb/scp_tb_cover_rice.sv dv/tb/scp_tb_cover_bind.sv
TB_SOURCES := dv/tb/scp_tb_if.sv dv/tb/scp_tb_pkg.sv dv/tb/scp_tb_axi_mem.sv dv/tb/scp_tb_axi_monitor.sv \
	dv/tb/scp_tb_enc_monitor.sv dv/tb/scp_tb_dec_monitor.sv dv/tb/scp_tb_read_monitor.sv $(COVER_SOURCES) dv/tb/tb.sv
TB_HEADERS := $(wildcard dv/tb/*.svh) $(wildcard dv/model/*.svh) $(wildcard dv/model/*.h)
MODEL_SOURCES := $(filter-out %selftest.c,$(wildcard dv/model/scp_*.c))
MODEL_DIR = $(abspath $(BUILD_DIR))/model
MODEL_LIB = $(MODEL_DIR)/libscp_model.a

BUILDS := large small
large_PARAMS := -GNUM_LANES=8 -GAXI_DATA_W=256
small_PARAMS := -GNUM_LANES=2 -GAXI_DATA_W=128

# The large build once more, with the RAM wrappers' macro branch and the macros' models
MACRO_MODELS := $(wildcard $(RTL_DIR)/common/macros/*.sv)
large-macro_PARAMS := $(large_PARAMS) +define+SCP_MACRO_SIM $(MACRO_MODELS)
MACRO_CASES := dv/tests/cases/macro.txt

REGRESSION := dv/tests/cases/regression.txt
RUN_TIMES := dv/tests/cases/run_times.txt
KNOWN_FAILING := dv/tests/known_failing.txt

# make test runs the CI list unless LIST=regression, and make regression every run
CI_CASES := dv/tests/cases/ci.txt
DEFERRED_CASES := dv/tests/cases/deferred.txt
LIST ?= ci
ifeq ($(LIST),ci)
LIST_SELECT := --select $(CI_CASES) --deferred $(DEFERRED_CASES) --mutants dv/mutants/table.csv
else ifneq ($(LIST),regression)
$(error LIST is ci or regression, not $(LIST))
endif

# SYNCASYNCNET is waived because assertions use the reset in disable iff
LINT_WAIVERS := -Wno-SYNCASYNCNET

# Compile through ccache where it is installed, so that the simulator's runtime library and
# the files that two builds share are compiled once
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export OBJCACHE

# Code that runs once at start-up is compiled without optimization
FAST_OPT ?= -O1
SLOW_OPT ?= -O0

# Style warnings are the job of the lint target, so they do not stop a simulation build
BASE_OPTIONS := --timing --assert -Wno-fatal --timescale 1ns/1ps \
	--x-assign unique --x-initial unique --top-module tb \
	-MAKEFLAGS OPT_FAST=$(FAST_OPT) -MAKEFLAGS OPT_SLOW=$(SLOW_OPT)

# Top-level testbenches compile their generated files in eight groups, so the design's large
# headers are parsed once a group instead of once a file. The mutant builds keep one file a
# compile, so that a fault recompiles only the files that it changes.
FINE_SPLIT := --output-split 10000 --output-split-cfuncs 1000 --output-groups 0
BUILD_SPLIT ?= --output-split 10000 --output-split-cfuncs 1000 --output-groups 8
SIM_OPTIONS := $(BASE_OPTIONS) $(BUILD_SPLIT)
SIM_FLAGS := --binary $(SIM_OPTIONS) --build-jobs $(JOBS)

# Line and branch counters go in the small build alone, and the cover points of the large
# parameters come from the macro build, which runs the large suite as well as its own. Line
# counters make a run up to three times slower, and the large suite runs the longest tests.
ifeq ($(COVERAGE),1)
small_COVERAGE := --coverage-line --coverage-user
large-macro_COVERAGE := --coverage-user
endif

# Registers start at zero, and a subset also runs from a random start state
SIM_RUN = $(BUILD_DIR)/$(1)/Vtb +test={test} +seed={seed} +verilator+seed+{seed} \
	+verilator+rand+reset+$(2) +verilator+coverage+file+{log}.dat
RANDOM_START_CASES := dv/tests/cases/second_simulator.txt
UNIT_CASES := dv/tests/cases/unit.txt
UNIT_BUILD_JOBS ?= 2
UNIT_RUN = env UNIT_BUILD_JOBS=$(UNIT_BUILD_JOBS) bash scripts/unit_test.sh {test} {seed} $(abspath $(BUILD_DIR))

.PHONY: all lint test regression sim elab model-test rd soak coverage coverage-report FORCE mutant-gen mutants unit formal formal-cover \
	example ctx-tables ctx-measure lossless-k cap-share clean $(addprefix lint-,$(BUILDS))

all: lint test

# Lint

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "== lint $* build: verilator"
	verilator --lint-only -Wall $(LINT_WAIVERS) $(RTL_INCLUDES) -f $(RTL_LIST) \
		--top-module scp_top $($*_PARAMS)
	@echo "== lint $* build: slang"
	slang --quiet $(RTL_INCLUDES) -f $(RTL_LIST) --top scp_top $($*_PARAMS)

# Simulation

sim: $(foreach b,$(BUILDS),$(BUILD_DIR)/$(b)/Vtb)

# The model is C, which Verilator would compile as C++, so it is linked as a library
$(MODEL_LIB): $(MODEL_SOURCES) $(wildcard dv/model/*.h) sw/scp_ctx_tables.h
	@mkdir -p $(MODEL_DIR)
	flock $(MODEL_DIR).lock $(MAKE) -C dv/model BUILD=$(MODEL_DIR) $(MODEL_LIB)

$(BUILD_DIR)/scp.f: $(RTL_DIR)/scp.f
	@mkdir -p $(BUILD_DIR)
	sed -e 's#^+incdir+rtl/#+incdir+$(RTL_DIR)/#' -e 's#^rtl/#$(RTL_DIR)/#' $< > $@

# Rebuild a testbench when its simulation options change, as with COVERAGE. The stamp is kept,
# because make would otherwise delete it and then rebuild the testbench on the next run.
.PRECIOUS: $(BUILD_DIR)/%.options
$(BUILD_DIR)/%.options: FORCE
	@mkdir -p $(BUILD_DIR)
	@echo '$(SIM_OPTIONS) $($*_COVERAGE)' | cmp -s - $@ || echo '$(SIM_OPTIONS) $($*_COVERAGE)' > $@

# The regression and the mutant runs may ask for the small testbench at once, so a lock lets
# one of them build it while the other waits and then finds it up to date. An old simulator is
# removed first, because the generated makefile does not relink it when only the model changed.
$(BUILD_DIR)/%/Vtb: $(RTL_SOURCES) $(RTL_LIST) $(TB_SOURCES) $(TB_HEADERS) $(MODEL_LIB) $(BUILD_DIR)/%.options
	@echo "== build $* testbench"
	@mkdir -p $(BUILD_DIR)/$*
	flock $(BUILD_DIR)/$*.lock sh -c 'if [ -e $@ ] && [ -z "$$(find $^ -newer $@)" ]; then exit 0; fi; rm -f $@; \
		verilator $(SIM_FLAGS) $($*_COVERAGE) $($*_PARAMS) $(RTL_INCLUDES) $(TB_INCLUDES) -Mdir $(BUILD_DIR)/$* \
		-o Vtb -f $(RTL_LIST) $(TB_SOURCES) $(MODEL_LIB) > $(BUILD_DIR)/$*/build.log 2>&1' \
		|| (tail -40 $(BUILD_DIR)/$*/build.log; exit 1)

include tools/tools.mk

# Timing models of the large build's lanes, from the netlists of make synth-large-<lane>
.PHONY: lane-models
lane-models:
	@for lane in $(LARGE_LANES); do \
		echo "== lane model $$lane"; \
		test -f $(LARGE_PARTS_DIR)/$$lane/$$lane.v || { echo "lane-models: no netlist of $$lane"; exit 1; }; \
		LANE=$$lane LANE_NETLIST=$(LARGE_PARTS_DIR)/$$lane/$$lane.v \
			LANE_MODEL=$(LARGE_PARTS_DIR)/$$lane/$${lane}_model.lib \
			sta -no_init -exit syn/lane_model.tcl > $(LARGE_PARTS_DIR)/$$lane/lane_model.log 2>&1 \
			|| { tail -5 $(LARGE_PARTS_DIR)/$$lane/lane_model.log; exit 1; }; \
		grep -v "^Warning" $(LARGE_PARTS_DIR)/$$lane/lane_model.log | grep -E "^(lane_model|Endpoint|u_|[a-z_]+_[io])" ; \
	done

# The unit testbenches, which build their own simulators, start while the top-level
# testbenches build, and each build's tests start as soon as it is done. The large suite runs
# on the macro build, the design that synthesis reads, so that one large testbench is built.
# Each suite keeps its own start state. The CI list is checked against the suites' lists
# before any run starts.
test: $(MODEL_LIB)
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --logs $(BUILD_DIR)/logs \
		--known $(KNOWN_FAILING) --times $(RUN_TIMES) --record $(BUILD_DIR)/run_times.txt \
		--build large-macro "$(MAKE) -s $(BUILD_DIR)/large-macro/Vtb" \
		--build small "$(MAKE) -s $(BUILD_DIR)/small/Vtb" --build-of large large-macro \
		--suite unit $(UNIT_CASES) "$(UNIT_RUN)" \
		--suite large $(REGRESSION) "$(call SIM_RUN,large-macro,0)" \
		--suite large-macro $(MACRO_CASES) "$(call SIM_RUN,large-macro,2)" \
		--suite small $(REGRESSION) "$(call SIM_RUN,small,0)" \
		--suite small-random $(RANDOM_START_CASES) "$(call SIM_RUN,small,2)" \
		$(ALT_SIM_SUITES) $(LIST_SELECT)

# Every run of every list with coverage, then its report, before a release and when a
# feature closes
regression:
	rm -f $(BUILD_DIR)/logs/*.dat
	status=0; \
	$(MAKE) test LIST=regression COVERAGE=1 || status=1; \
	$(MAKE) coverage-report LIST=regression || status=1; \
	exit $$status

# Line, branch and cover-point coverage of the runs of LIST. CI runs make test with
# COVERAGE=1 and then coverage-report on the same data, so each run takes place once.
COVERAGE_TARGET := 90
ifeq ($(LIST),ci)
COVERAGE_SUITES := --suite large $(CI_CASES) --suite large-macro $(CI_CASES) \
	--suite small $(CI_CASES) --suite small-random $(CI_CASES)
else
COVERAGE_SUITES := --suite large $(REGRESSION) --suite large-macro $(MACRO_CASES) \
	--suite small $(REGRESSION) --suite small-random $(RANDOM_START_CASES)
endif
coverage:
	rm -f $(BUILD_DIR)/coverage/logs/*.dat
	status=0; \
	$(MAKE) test COVERAGE=1 BUILD_DIR=$(BUILD_DIR)/coverage || status=1; \
	$(MAKE) coverage-report BUILD_DIR=$(BUILD_DIR)/coverage || status=1; \
	exit $$status

coverage-report:
	$(PYTHON) scripts/coverage_report.py --logs $(BUILD_DIR)/logs --known $(KNOWN_FAILING) \
		$(COVERAGE_SUITES) --exclusions dv/coverage/exclusions.txt \
		--known-misses dv/coverage/known_misses.txt --target $(COVERAGE_TARGET) \
		--misses $(BUILD_DIR)/coverage_misses.txt --info $(BUILD_DIR)/coverage.info

# C++ of the small testbench, not compiled. Mutant builds run this from a folder holding a
# changed copy of rtl/, so that they recompile only the files that the fault changed. A
# verdict needs no coverage, so the mutants' own testbench leaves it out.
GEN_DIR ?= $(BUILD_DIR)/gen
MUTANT_SPLIT ?= $(FINE_SPLIT)
MUTANT_OPTIONS := $(BASE_OPTIONS) $(MUTANT_SPLIT)
mutant-gen:
	verilator --cc --exe --main $(MUTANT_OPTIONS) $(small_PARAMS) $(RTL_INCLUDES) $(TB_INCLUDES) \
		-Mdir $(GEN_DIR) -o Vtb -f rtl/scp.f $(TB_SOURCES) $(MODEL_LIB) > /dev/null

# Deliberate one-line faults of the units listed in dv/mutants/units.txt
MUTANT_JOBS ?= 4
MUTANT_BUILD_JOBS ?= 2
mutants:
	$(PYTHON) scripts/mutants.py run --units-file dv/mutants/units.txt --jobs $(MUTANT_JOBS) \
		--build $(BUILD_DIR)/mutants --build-jobs $(MUTANT_BUILD_JOBS)

# Unit testbenches alone
unit:
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --logs $(BUILD_DIR)/logs \
		--suite unit $(UNIT_CASES) "$(UNIT_RUN)"

# Formal proofs of tile order in scp_sched and index order in scp_pack
formal:
	@mkdir -p $(abspath $(BUILD_DIR))/formal
	cd formal/sched && sby -f --prefix $(abspath $(BUILD_DIR))/formal/sched sched_order.sby
	cd formal/pack && sby -f --prefix $(abspath $(BUILD_DIR))/formal/pack scp_pack.sby order content order_caps content_caps

# Reachability of a whole encode frame in the packer proof, which takes minutes
formal-cover:
	@mkdir -p $(abspath $(BUILD_DIR))/formal
	cd formal/pack && sby -f --prefix $(abspath $(BUILD_DIR))/formal/pack scp_pack.sby cover

# Reference model's own tests
model-test:
	$(MAKE) -C dv/model BUILD=$(MODEL_DIR) test

# Context-init tables per QP class (sw/scp_ctx_tables.h) and their gain on unseen frames
ctx-tables:
	$(MAKE) -C dv/model BUILD=$(MODEL_DIR) ctx-tables

ctx-measure:
	$(MAKE) -C dv/model BUILD=$(MODEL_DIR) ctx-measure

# Recommended lossless Rice parameter per bit depth, from the model's synthetic lossless tiles
lossless-k:
	$(MAKE) -C dv/model BUILD=$(MODEL_DIR) lossless-k

# Cap share at which lossless tiles stay lossless, and title-card QP, from the model
cap-share:
	$(MAKE) -C dv/model BUILD=$(MODEL_DIR) cap-share

# The requirements' example frame at full size on the large build, outside CI. QUANT is the
# descriptor's quantizer (1 sign hiding, 2 TCQ), AMPLITUDE 0 picks the content from the budget,
# and EXAMPLE_FLAGS=+model_only runs the model alone.
QUANT ?= 1
AMPLITUDE ?= 0
EXAMPLE_FLAGS ?=
example: $(BUILD_DIR)/large/Vtb
	@mkdir -p $(BUILD_DIR)/logs
	{ $(BUILD_DIR)/large/Vtb +test=rate_example_full +seed=1 +quant=$(QUANT) +amplitude=$(AMPLITUDE) \
		+timeout=4000000000 $(EXAMPLE_FLAGS); echo $$? > $(BUILD_DIR)/logs/example.status; } \
		| tee $(BUILD_DIR)/logs/example.log
	@exit $$(cat $(BUILD_DIR)/logs/example.status)

# Seeds that failed a soak on new seeds, run as the regression runs its suites, outside CI
SOAK_CASES := dv/tests/cases/soak.txt
soak: $(MODEL_LIB)
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --logs $(BUILD_DIR)/soak-logs --known $(KNOWN_FAILING) \
		--build large-macro "$(MAKE) -s $(BUILD_DIR)/large-macro/Vtb" --build-of large large-macro \
		--suite large $(SOAK_CASES) "$(call SIM_RUN,large-macro,0)"

# Trellis rate-distortion figures against their targets, outside CI
rd:
	$(MAKE) -C dv/model BUILD=$(MODEL_DIR) rd

clean:
	rm -rf $(BUILD_DIR)
