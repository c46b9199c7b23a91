export DESIGN_NAME = ang_tracker

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk

# Macros placed against the core edge left the routes to the port pins no
# room, and the detailed route ended with thousands of spacing faults on M4
# along the die edges, so the core keeps a ring of 15 um inside the pins.
export CORE_MARGIN = 15

# The automatic placement left M4 spacing faults in clusters beside the
# register files, so each memory's tiles are stacked with their pin edges
# facing wide channels and their pins off the M5 tracks.
export MACRO_PLACEMENT_TCL = $(PNR_SOURCE_DIR)ang_tracker/macros.tcl

# The ports of the read data and the last round sit on the top edge above
# the macro row that feeds them, each bit above its own tile pair.
export PRE_IO_PLACEMENT_TCL = $(PNR_SOURCE_DIR)ang_tracker/pins.tcl
