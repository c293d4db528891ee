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
TB_SOURCES := dv/tb/scp_tb_if.sv dv/tb/scp_tb_pkg.sv dv/tb/scp_tb_axi_mem.sv dv/tb/scp_tb_axi_monitor.sv \
	dv/tb/scp_tb_enc_monitor.sv dv/tb/scp_tb_dec_monitor.sv dv/tb/tb.sv
TB_HEADERS := $(wildcard dv/tb/*.svh) $(wildcard dv/model/*.svh) $(wildcard dv/model/*.h)
MODEL_SOURCES := $(filter-out %selftest.c,$(wildcard dv/model/scp_*.c))
MODEL_DIR = $(abspath $(BUILD_DIR))/model
MODEL_LIB = $(MODEL_DIR)/libscp_model.a

BUILDS := large small
large_PARAMS := -GNUM_LANES=8 -GAXI_DATA_W=256
small_PARAMS := -GNUM_LANES=2 -GAXI_DATA_W=128

REGRESSION := dv/tests/cases/regression.txt
KNOWN_FAILING := dv/tests/known_failing.txt

# SYNCASYNCNET is waived because assertions use the reset in disable iff
LINT_WAIVERS := -Wno-SYNCASYNCNET

# Style warnings are the job of the lint target, so they do not stop a simulation build
SIM_FLAGS := --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
	--x-assign unique --x-initial unique --top-module tb \
	--output-split 10000 --output-split-cfuncs 1000 -CFLAGS -O1 --build-jobs $(JOBS)
ifeq ($(COVERAGE),1)
SIM_FLAGS += --coverage-line --coverage-user
endif

# Registers start at zero, and a subset also runs from a random start state
SIM_RUN = $(BUILD_DIR)/$(1)/Vtb +test={test} +seed={seed} +verilator+seed+{seed} \
	+verilator+rand+reset+$(2) +verilator+coverage+file+{log}.dat
RANDOM_START_CASES := dv/tests/cases/second_simulator.txt
UNIT_CASES := dv/tests/cases/unit.txt
UNIT_RUN = bash scripts/unit_test.sh {test} {seed} $(abspath $(BUILD_DIR))

.PHONY: all lint test sim elab model-test rd coverage mutant-test mutants unit formal formal-cover clean $(addprefix lint-,$(BUILDS))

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
$(MODEL_LIB): $(MODEL_SOURCES) $(wildcard dv/model/*.h)
	$(MAKE) -C dv/model BUILD=$(MODEL_DIR) $(MODEL_LIB)

$(BUILD_DIR)/scp.f: $(RTL_DIR)/scp.f
	@mkdir -p $(BUILD_DIR)
	sed -e 's#^+incdir+rtl/#+incdir+$(RTL_DIR)/#' -e 's#^rtl/#$(RTL_DIR)/#' $< > $@

$(BUILD_DIR)/%/Vtb: $(RTL_SOURCES) $(RTL_LIST) $(TB_SOURCES) $(TB_HEADERS) $(MODEL_LIB)
	@echo "== build $* testbench"
	@mkdir -p $(BUILD_DIR)/$*
	verilator $(SIM_FLAGS) $($*_PARAMS) $(RTL_INCLUDES) $(TB_INCLUDES) -Mdir $(BUILD_DIR)/$* \
		-o Vtb -f $(RTL_LIST) $(TB_SOURCES) $(MODEL_LIB) \
		> $(BUILD_DIR)/$*/build.log 2>&1 || (tail -40 $(BUILD_DIR)/$*/build.log; exit 1)

include tools/tools.mk

test: sim
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --logs $(BUILD_DIR)/logs \
		--known $(KNOWN_FAILING) \
		--suite large $(REGRESSION) "$(call SIM_RUN,large,0)" \
		--suite small $(REGRESSION) "$(call SIM_RUN,small,0)" \
		--suite small-random $(RANDOM_START_CASES) "$(call SIM_RUN,small,2)" \
		--suite unit $(UNIT_CASES) "$(UNIT_RUN)" \
		$(ALT_SIM_SUITES)

coverage:
	$(MAKE) test COVERAGE=1 BUILD_DIR=$(BUILD_DIR)/coverage
	verilator_coverage --write-info $(BUILD_DIR)/coverage/coverage.info \
		$(BUILD_DIR)/coverage/logs/*.dat

# One test on the small build, for mutants: exit 0 passes, 1 fails, 2 does not build or run.
# Make exits 2 from any failed recipe, so the test runs while the makefile is read, and a
# failure leaves the phony target out of date under -q, which makes make exit 1.
ifeq ($(MAKECMDGOALS),mutant-test)
MUTANT_STATUS := $(shell $(PYTHON) scripts/run_tests.py --single "$(TEST)" \
	--build-command "$(MAKE) -s $(BUILD_DIR)/small/Vtb RTL_DIR=$(RTL_DIR) BUILD_DIR=$(BUILD_DIR) \
	JOBS=$(JOBS)" --logs $(BUILD_DIR)/logs "$(call SIM_RUN,small,0)" >&2; echo $$?)
ifeq ($(MUTANT_STATUS),1)
MAKEFLAGS += -q
else ifneq ($(MUTANT_STATUS),0)
$(error mutant-test: $(TEST) did not build or run)
endif
endif

mutant-test:
	@:

# Deliberate one-line faults of the units listed in dv/mutants/units.txt
MUTANT_JOBS ?= 4
mutants:
	$(PYTHON) scripts/mutants.py run --units-file dv/mutants/units.txt --jobs $(MUTANT_JOBS)

# Unit testbenches alone
unit:
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --logs $(BUILD_DIR)/logs \
		--suite unit $(UNIT_CASES) "$(UNIT_RUN)"

# Formal proofs of tile order in scp_sched and index order in scp_pack
formal:
	@mkdir -p $(abspath $(BUILD_DIR))/formal
	cd formal/sched && sby -f --prefix $(abspath $(BUILD_DIR))/formal/sched sched_order.sby
	cd formal/pack && sby -f --prefix $(abspath $(BUILD_DIR))/formal/pack scp_pack.sby order content

# Reachability of a whole encode frame in the packer proof, which takes minutes
formal-cover:
	@mkdir -p $(abspath $(BUILD_DIR))/formal
	cd formal/pack && sby -f --prefix $(abspath $(BUILD_DIR))/formal/pack scp_pack.sby cover

# Reference model's own tests
model-test:
	$(MAKE) -C dv/model BUILD=$(MODEL_DIR) test

# Trellis rate-distortion figures against their targets, outside CI
rd:
	$(MAKE) -C dv/model BUILD=$(MODEL_DIR) rd

clean:
	rm -rf $(BUILD_DIR)
