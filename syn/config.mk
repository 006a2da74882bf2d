# Layout of one unit of the reduced build on ASAP7
export PLATFORM = asap7
export DESIGN_NAME ?= gg_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# The synthesized netlist comes in as SYNTH_NETLIST_FILES from the make call
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# Macros and corners
PNR_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl

# Margins for repair at both corners
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 10
