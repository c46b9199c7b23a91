export DESIGN_NAME = ang_reenc

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk
