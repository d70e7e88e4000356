# Layout of the group-by engine at the layout size (two channels, 16 entries)
# on ASAP7, from the synthesized netlist. It takes the join's constraints,
# since both blocks have the same ports and reset synchronizer. layout.mk
# passes LAYOUT_HOME and LAYOUT_NETLIST.

export PLATFORM    = asap7
export DESIGN_NAME = avh_group_by_layout

export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE            = $(LAYOUT_HOME)/avh_layout.sdc

# MACROS
# The single-corner RAM models serve both timing corners. They have no
# layout of their own, so the GDS merge leaves them empty.
LAYOUT_MACROS = fakeram7_64x256 fakeregfile_128x64 fakeram_256x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# SIGN-OFF FIGURES
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)/signoff.tcl
