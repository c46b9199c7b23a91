export DESIGN_NAME = ang_regs

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk
