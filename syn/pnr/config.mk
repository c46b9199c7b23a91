PNR_SOURCE_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(abspath $(PNR_SOURCE_DIR)../ang.sdc)

# macros behind the ram wrappers
PNR_MACROS := fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x256 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The steps before the clock tree read the slow corner alone, because with an
# ideal clock they repair only setup, slew and load, which it binds. From the
# tree on, corner_modes.tcl adds the fast corner and times each corner in a
# mode of its own. CORNERS stays unset, because the flow would put its
# corners into one mode.
export CORNER = WC
export MODE_CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export PRE_CTS_TCL = $(PNR_SOURCE_DIR)corner_modes.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_SOURCE_DIR)corner_modes.tcl
export PRE_DETAIL_ROUTE_TCL = $(PNR_SOURCE_DIR)corner_modes.tcl
export PRE_FINAL_REPORT_TCL = $(PNR_SOURCE_DIR)corner_modes.tcl

# floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO ?= 1

# units have thousands of port bits, so pins take every track
export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks

# repairs
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0
export POST_CTS_TCL = $(PNR_SOURCE_DIR)cts_hold.tcl

# hold again on the extracted wires of the detailed route, then the faulty
# nets of the route are routed again (route.tcl)
export ROUTE_HOLD_MARGIN ?= 5
export POST_DETAIL_ROUTE_TCL = $(PNR_SOURCE_DIR)route.tcl
