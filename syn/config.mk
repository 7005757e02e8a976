# Layout settings for OpenROAD-flow-scripts. One file serves every block that
# make pnr lays out, and the caller sets DESIGN_NAME and SYNTH_NETLIST_FILES.
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= tmw_router
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(SYN_DIR)/tmw_noc.sdc

# CORNERS
# Repair and sign-off at the slow (WC) and the fast (BC) corner. Macro
# libraries in ADDITIONAL_LIBS join both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# MACROS
# The register-file macros that the RAM wrapper may place. The macros have no
# layout in the platform's GDS.
include $(SYN_DIR)/macros.mk
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# The macros keep their pins on M4 along one edge, between power stripes of
# their own. With a halo of 2 um the pins that faced a neighbouring macro
# could not be reached. A halo of 10 um routed the tile clean once, but pin
# access stays marginal (the physical design note has the runs).
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY = fake.*

# TIMING REPAIR
# Repair every failing end point after clock tree synthesis, and leave a
# little hold margin for the difference between estimated and extracted
# wires.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0

# REPORTS
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_checks.tcl
