export DESIGN_NAME = ang_mem

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk
