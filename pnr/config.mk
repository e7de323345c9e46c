# One layout configuration for every unit; DESIGN_NAME and SYNTH_NETLIST_FILES come from the command line
PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

ifeq ($(strip $(DESIGN_NAME)),)
$(error DESIGN_NAME must name the unit)
endif
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
$(error SYNTH_NETLIST_FILES must name the unit's netlist)
endif

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(abspath $(PNR_CONFIG_DIR)../syn/tsr.sdc)

# RAM macros of the frame store, the detector's rings and the retry engine's buffers, in the platform's views
PNR_MACROS = fakeram7_256x32 fakeram_512x8 fakeregfile_128x64 fakeram7_128x64 fakeram7_2048x39
export ADDITIONAL_LEFS += $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS += $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 5 5
export GDS_ALLOW_EMPTY = fake.*

# The register files are left sideways on M4, never through a via from M5 (see README.rst)
PNR_REGISTER_FILE_BLOCKS = tsr_frame_store tsr_top
ifneq ($(filter $(DESIGN_NAME),$(PNR_REGISTER_FILE_BLOCKS)),)
export PRE_DETAIL_ROUTE_TCL = $(PNR_CONFIG_DIR)frame_store_pin_access.tcl
endif

# Hold is repaired to 30 ps, so that the routed block keeps the 20 ps that make pnr asks for after
# detailed routing, which took up to 8 ps of hold at the fast corner
export HOLD_SLACK_MARGIN ?= 30
export POST_CTS_TCL = $(PNR_CONFIG_DIR)hold_repair.tcl

# The flow drops HOLD_SLACK_MARGIN after global routing, so a repair after detailed routing reads it here
export PNR_ROUTED_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)

# Buffer budget of that repair, in percent of the instances. A block with many registers loaded
# straight from its inputs needs more, because the ports' 50 ps minimum delay leaves each of them
# short of hold at WC (see README.rst)
export PNR_HOLD_BUFFER_PERCENT ?= 60

# Slack per corner, port slack and unrouted nets, read by make pnr
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)unit_report.tcl

# The final DRC check takes the die in windows of up to this many um a side, one at a time, which
# bounds its memory on the large blocks (see README.rst)
export FINAL_DRC_WINDOW ?= 100
