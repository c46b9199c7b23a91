export DESIGN_NAME = ang_aes

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk
