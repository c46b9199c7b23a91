export DESIGN_NAME = ang_policy

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk
