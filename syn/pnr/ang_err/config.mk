export DESIGN_NAME = ang_err

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk
