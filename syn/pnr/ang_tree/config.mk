export DESIGN_NAME = ang_tree

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk

# the metadata cache inside is placed as when it is laid out alone
export CORE_UTILIZATION = 40
export MACRO_PLACEMENT_TCL = $(PNR_SOURCE_DIR)ang_mcache/macros.tcl
