# Layout of one unit on ASAP7. The make target sets DESIGN_NAME and SYNTH_NETLIST_FILES, so this
# file serves every unit.

LAYOUT_DIR := $(dir $(DESIGN_CONFIG))

export PLATFORM    = asap7
export SDC_FILE    = $(LAYOUT_DIR)kl_top.sdc

# Slow corner for the flow, both corners for sign-off
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file and SRAM macros
MACROS = fakeregfile_128x64 fakeram7_2048x39 fakeram7_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)macro_pin_tracks.tcl

# The accumulator's 128 register files go in a regular array
ifeq ($(DESIGN_NAME),kl_hist_flat)
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)hist_macros.tcl
export POST_PDN_TCL = $(LAYOUT_DIR)hist_pin_edges.tcl
endif

# The correlator monitor's search has about 4,900 ports, a few more than every second M4 and M5
# track around its core holds, so its pins may take every track
ifeq ($(DESIGN_NAME),kl_mon_search_flat)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Floorplan and placement
export CORE_UTILIZATION       = 25
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY_LB_ADDON = 0.2

# The reset is timed from clock tree synthesis on, once placement has buffered it
export PRE_CTS_TCL = $(LAYOUT_DIR)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)signoff_report.tcl
