export DESIGN_NAME = ang_tracker

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk
