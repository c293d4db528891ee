# Synthesis of the whole design and layout of one unit

GATESYN ?= gatesyn
LAYPNR ?= laypnr
# FLOW_HOME names the OpenROAD-flow-scripts flow folder of the machine
ifndef FLOW_HOME
$(if $(filter synth pnr pnr-% synth-%,$(MAKECMDGOALS)),$(error FLOW_HOME is not set))
endif
PNR_UNIT ?= scp_ctx
PNR_DIR = $(abspath $(BUILD_DIR))/pnr/$(PNR_UNIT)
PNR_REPORT = $(PNR_DIR)/reports/asap7/$(PNR_UNIT)/base/6_finish.rpt

.PHONY: synth synth-unit synth-large-parts synth-large-crossing pnr $(addprefix synth-,$(BUILDS)) \
	$(addprefix synth-large-,$(LARGE_PARTS))

# Whole design at the slow corner, with the RAM macros as Liberty cells
synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	@echo "== synth $* build"
	@mkdir -p $(BUILD_DIR)/synth/$*
	$(GATESYN) tools/synth_full.tcl $(BUILD_DIR)/synth/$* $(JOBS) scp_top $(subst -G,,$($*_PARAMS)) \
		> $(BUILD_DIR)/synth/$*/synth.log 2>&1 || (tail -20 $(BUILD_DIR)/synth/$*/synth.log; exit 1)
	@grep -h "FLOW-04[0-6]" $(BUILD_DIR)/synth/$*/synth.log
	@grep -v "^#" $(BUILD_DIR)/synth/$*/results.txt

# The large build in parts: the top with its lanes as black boxes, then one lane of each kind
# alone, because the whole large build needs more memory than the machine has
LARGE_PARTS := top scp_enc_lane scp_dec_lane
LARGE_LANES := scp_enc_lane scp_dec_lane
LARGE_PARTS_DIR = $(BUILD_DIR)/synth/large-parts

synth-large-parts: $(addprefix synth-large-,$(LARGE_PARTS))

# The lanes are timed at their pins by a model that takes the port budgets of the constraints
LANE_BOX_LIB = $(LARGE_PARTS_DIR)/top/lanes.lib

synth-large-top:
	@echo "== synth large build: top, lanes as black boxes"
	@mkdir -p $(LARGE_PARTS_DIR)/top
	$(GATESYN) ports $(addprefix --top ,$(LARGE_LANES)) $(RTL_INCLUDES) -f $(RTL_LIST) \
		-o $(LARGE_PARTS_DIR)/top/lane_ports.json
	python3 scripts/box_liberty.py --ports $(LARGE_PARTS_DIR)/top/lane_ports.json \
		--sdc syn/constraints.sdc --out $(LANE_BOX_LIB) $(LARGE_LANES)
	SYNTH_BLACKBOXES="$(LARGE_LANES)" SYNTH_BOX_LIBS=$(LANE_BOX_LIB) $(GATESYN) tools/synth_full.tcl $(LARGE_PARTS_DIR)/top $(JOBS) \
		scp_top $(subst -G,,$(large_PARAMS)) \
		> $(LARGE_PARTS_DIR)/top/synth.log 2>&1 || (tail -20 $(LARGE_PARTS_DIR)/top/synth.log; exit 1)
	@grep -h "FLOW-04[0-6]" $(LARGE_PARTS_DIR)/top/synth.log
	@grep -v "^#" $(LARGE_PARTS_DIR)/top/results.txt

# The top again, with the lanes timed by models of their own netlists (make lane-models), so that
# the paths across the lane boundary are timed whole
synth-large-crossing:
	@echo "== synth large build: top, lanes as models of their netlists"
	@mkdir -p $(LARGE_PARTS_DIR)/crossing
	SYNTH_BLACKBOXES="$(LARGE_LANES)" \
		SYNTH_BOX_LIBS="$(foreach lane,$(LARGE_LANES),$(LARGE_PARTS_DIR)/$(lane)/$(lane)_model.lib)" \
		$(GATESYN) tools/synth_full.tcl $(LARGE_PARTS_DIR)/crossing $(JOBS) scp_top $(subst -G,,$(large_PARAMS)) \
		> $(LARGE_PARTS_DIR)/crossing/synth.log 2>&1 || (tail -20 $(LARGE_PARTS_DIR)/crossing/synth.log; exit 1)
	@grep -h "FLOW-04[0-6]" $(LARGE_PARTS_DIR)/crossing/synth.log
	@grep -v "^#" $(LARGE_PARTS_DIR)/crossing/results.txt

$(addprefix synth-large-,$(LARGE_LANES)): synth-large-%:
	@echo "== synth large build: $* alone"
	@mkdir -p $(LARGE_PARTS_DIR)/$*
	$(GATESYN) tools/synth_full.tcl $(LARGE_PARTS_DIR)/$* $(JOBS) $* $(filter AXI_DATA_W=%,$(subst -G,,$(large_PARAMS))) \
		> $(LARGE_PARTS_DIR)/$*/synth.log 2>&1 || (tail -20 $(LARGE_PARTS_DIR)/$*/synth.log; exit 1)
	@grep -h "FLOW-04[0-6]" $(LARGE_PARTS_DIR)/$*/synth.log
	@grep -v "^#" $(LARGE_PARTS_DIR)/$*/results.txt
	@echo "== worst port paths of $* (ideal clock)"
	@grep -m 1 "^Endpoint" $(LARGE_PARTS_DIR)/$*/inputs.txt
	@grep -m 1 "^Endpoint" $(LARGE_PARTS_DIR)/$*/outputs.txt

# One unit alone at the slow corner with its default parameters (make synth-unit UNIT=scp_deq)
UNIT ?=
UNIT_DIR = $(BUILD_DIR)/synth/unit/$(UNIT)

synth-unit:
	@test -n "$(UNIT)" || (echo "synth-unit: set UNIT to a module name"; exit 1)
	@echo "== synth unit $(UNIT)"
	@mkdir -p $(UNIT_DIR)
	$(GATESYN) tools/synth_full.tcl $(UNIT_DIR) $(JOBS) $(UNIT) \
		> $(UNIT_DIR)/synth.log 2>&1 || (tail -20 $(UNIT_DIR)/synth.log; exit 1)
	@grep -h "FLOW-04[0-6]" $(UNIT_DIR)/synth.log
	@grep -v "^#" $(UNIT_DIR)/results.txt

# Layouts listed in syn/pnr_units.txt, each synthesized alone and taken through the stock flow
# (make pnr for all of them, make pnr-unit PNR_UNIT=name for one)
PNR_LIST := syn/pnr_units.txt
PNR_LAYOUTS := $(shell awk '!/^\#/ && NF {print $$1}' $(PNR_LIST))
PNR_UNIT ?= scp_ctx
PNR_CORES ?= 1
PNR_PARALLEL ?= 2
PNR_ROOT = $(abspath $(BUILD_DIR))/pnr

.PHONY: pnr pnr-unit pnr-table $(addprefix pnr-layout-,$(PNR_LAYOUTS))

pnr:
	@command -v $(LAYPNR) > /dev/null || (echo "pnr: $(LAYPNR) not found"; exit 1)
	-@$(MAKE) -k -j$(PNR_PARALLEL) $(addprefix pnr-layout-,$(PNR_LAYOUTS))
	@python3 scripts/pnr_table.py --list $(PNR_LIST) --dir $(PNR_ROOT)
	@$(MAKE) pnr-equiv-all

pnr-unit:
	@$(if $(filter $(PNR_UNIT),$(PNR_LAYOUTS)),,echo "pnr-unit: $(PNR_UNIT) is not in $(PNR_LIST)"; exit 1)
	@$(MAKE) pnr-layout-$(PNR_UNIT)
	@python3 scripts/pnr_table.py --list $(PNR_LIST) --dir $(PNR_ROOT) --only $(PNR_UNIT)

pnr-table:
	@python3 scripts/pnr_table.py --list $(PNR_LIST) --dir $(PNR_ROOT)

$(addprefix pnr-layout-,$(PNR_LAYOUTS)): pnr-layout-%:
	@command -v $(LAYPNR) > /dev/null || (echo "pnr: $(LAYPNR) not found"; exit 1)
	@bash tools/pnr_unit.sh $(PNR_LIST) $* $(PNR_ROOT)/$* $(PNR_CORES)

# Equivalence of each routed netlist with its RTL, after make pnr. PNR_ROOT holds one folder a
# unit, as make pnr writes them, and PNR_UNITS defaults to every unit folder there, so that a
# unit whose layout left no netlist fails.
PNR_ROOT ?= $(abspath $(BUILD_DIR))/pnr
PNR_UNITS ?= $(notdir $(patsubst %/,%,$(wildcard $(PNR_ROOT)/*/)))
PNR_EQUIV_DIR = $(abspath $(BUILD_DIR))/equiv/pnr

.PHONY: pnr-equiv pnr-equiv-all

pnr-equiv:
	@test -n "$$FLOW_HOME" || (echo "pnr-equiv: FLOW_HOME is not set"; exit 1)
	@echo "== pnr-equiv $(PNR_UNIT)"
	EQUIV_THREADS=$(JOBS) bash tools/equiv_pnr.sh $(PNR_UNIT) $(PNR_ROOT)/$(PNR_UNIT) $(PNR_EQUIV_DIR)/$(PNR_UNIT)

pnr-equiv-all:
	@test -n "$$FLOW_HOME" || (echo "pnr-equiv-all: FLOW_HOME is not set"; exit 1)
	@test -n "$(PNR_UNITS)" || (echo "pnr-equiv-all: no routed unit under $(PNR_ROOT)"; exit 1)
	@failed=""; \
	for unit in $(PNR_UNITS); do \
		echo "== pnr-equiv $$unit"; \
		EQUIV_THREADS=$(JOBS) bash tools/equiv_pnr.sh $$unit $(PNR_ROOT)/$$unit $(PNR_EQUIV_DIR)/$$unit \
			|| failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-equiv-all: no proof for$$failed"; exit 1; fi; \
	echo "pnr-equiv-all: every routed netlist is equivalent to its RTL"
