export DESIGN_NAME = ang_policy

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk

export MACRO_PLACEMENT_TCL = $(PNR_SOURCE_DIR)ang_policy/macros.tcl
