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

# Register-file macro of the payload buffer and SRAM macro of the pattern
# memory. Their Liberty files have one view only (TT, 0.7 V, 25 C), which
# serves at both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
# With a 2 um halo the router left end-of-line and spacing faults at three
# macro pins that sit 24 nm from the macro's own power straps, because cells
# crowded their access. A 5 um halo routes them clean.
export MACRO_PLACE_HALO = 5 5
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
