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
# The macros keep all their pins on M4 along one long edge, at a pitch of
# three M4 tracks, with M1 to M4 blocked over the rest of the macro. A pin
# can only be left westward on M4 (eastward when mirrored) and then taken up
# to M5 or down to M3, so the ground in front of the pin edge must be free.
# The macros are placed by hand in two columns at the core edges, pins
# towards the core, and no pin edge faces another macro.
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export MACRO_PLACE_HALO = 10 10
# No rows within 5 um of a macro, so the strip in front of the pins holds no
# cells, no M1 and M2 rails and no rail vias up to M5, whose M3 and M4
# landings would block the escapes of the pins.
export MACRO_ROWS_HALO_X = 5
export MACRO_ROWS_HALO_Y = 2
# Pins stay off the edge behind the macro columns.
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/io_exclude.tcl
export GDS_ALLOW_EMPTY = fake.*

# TIMING REPAIR
# Repair every failing end point after clock tree synthesis. Repair works on
# estimated wires and sign-off on extracted ones, so both checks keep 10 ps
# beyond the clock uncertainty of the SDC for the difference.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 10

# REPORTS
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_checks.tcl
