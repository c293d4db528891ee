# Scorpius-CABAC layout settings for OpenROAD-flow-scripts

SCP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME ?= scp_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources and constraints
# The clock (clk_i, 2780 ps) and the port budgets are set in the SDC file.
export VERILOG_FILES ?= $(addprefix $(SCP_ROOT)/,$(filter-out +%,$(shell cat $(SCP_ROOT)/rtl/scp.f)))
export VERILOG_INCLUDE_DIRS = $(SCP_ROOT)/rtl/common
export SDC_FILE = $(SCP_ROOT)/syn/constraints.sdc

# RAM macros
SCP_MACROS = fakeregfile_64x64 fakeregfile_32x46 fakeram7_2048x39 \
	fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(SCP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SCP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
SCP_MACRO_HALO ?= 2
export MACRO_PLACE_HALO = $(SCP_MACRO_HALO) $(SCP_MACRO_HALO)

# The macros have no GDS of their own, so their cells stay empty in the merged layout.
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Pins
# A unit laid out alone has far more pins than its area gives room for at the default spacing,
# so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Per-corner timing and net counts after the final report
export POST_FINAL_REPORT_TCL = $(SCP_ROOT)/syn/final_checks.tcl
