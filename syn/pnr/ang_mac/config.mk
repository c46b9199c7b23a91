export DESIGN_NAME = ang_mac

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk
