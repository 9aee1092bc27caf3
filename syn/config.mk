# Layout of one unit on ASAP7; the unit comes in as DESIGN_NAME
ifeq ($(strip $(DESIGN_NAME)),)
$(error DESIGN_NAME must name the unit to lay out)
endif

settings_dir := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export SDC_FILE = $(settings_dir)unit.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file macro of the payload buffer. Its Liberty has one view only
# (TT, 0.7 V, 25 C), which serves at both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
# The macro's pins sit on one M4 edge, between the ends of its own power
# straps. Left to the macro placer, that edge faced the die's edge, and every
# pin net had to reach it through the 8 um channel beside the core boundary,
# where the router left 336 (5 um halo) and 461 (8 um halo) spacing, end-of-line
# and short faults on M4 and V5. The macro is therefore placed by our own
# script at the core's right edge, pins facing the cells, with the halo as a
# placement blockage on every side but the boundary. The halo only acts on a
# unit with a macro.
export MACRO_PLACE_HALO = 8 8
export MACRO_PLACEMENT_TCL = $(settings_dir)macro_place.tcl
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Hold is repaired on global-route parasitics, and the detailed route then
# moves short paths by a few ps either way, so repair aims 20 ps above zero.
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(settings_dir)hold_repair.tcl

# Per-corner slack and the routing count for the sign-off script
export POST_FINAL_REPORT_TCL = $(settings_dir)signoff_report.tcl
