export DESIGN_NAME = ang_tracker

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk

# Macros placed against the core edge left the routes to the port pins no
# room, and the detailed route ended with thousands of spacing faults on M4
# along the die edges, so the core keeps a ring of 15 um inside the pins.
export CORE_MARGIN = 15
