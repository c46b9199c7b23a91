export DESIGN_NAME = ang_mcache

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk

# The pin edges of the line rams face channels in the middle of the die,
# because the automatic placement put a ram 4 um from the core edge and the
# global route could not carry the port nets past it.
export CORE_UTILIZATION = 40
export MACRO_PLACEMENT_TCL = $(PNR_SOURCE_DIR)ang_mcache/macros.tcl
