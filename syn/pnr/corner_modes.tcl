# Each corner is timed in a mode of its own, as in the sign-off report, so
# that the port clock follows the tree of that corner alone. With both corners
# in one mode, a path from an input was launched at WC as early as the tree
# delivers the clock at BC, and the repairs padded it for hold at WC.
set corners $::env(MODE_CORNERS)
set constraints $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc $constraints

# the step has read the libraries of the first corner
foreach corner $corners {
  foreach liberty $::env(${corner}_LIB_FILES) {
    if {$liberty ni $::env(LIB_FILES)} {
      read_liberty $liberty
    }
  }
}

# one mode and one scene per corner
foreach corner $corners {
  read_sdc -mode $corner $constraints
}
foreach corner $corners {
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}
file delete $constraints

# The step writes the constraints of the mode of commands. Its power report
# needs a corner for each scene and takes them from the corner list.
set_mode [lindex $corners 0]
set ::env(CORNERS) $corners
