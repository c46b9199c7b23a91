export DESIGN_NAME = ang_front

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk
