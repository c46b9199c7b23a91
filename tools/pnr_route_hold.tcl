# hold at every corner on the extracted wires of the detailed route, with the
# touched nets routed again. An end that misses hold may take setup slack,
# because a hold miss fails at any clock. The setup margin of minus one
# period keeps this pass from chasing setup, which the steps before repair.
set period [get_property [get_clocks clk] period]
repair_routed_timing -skip_design -skip_layers \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -setup_margin [expr {-$period}] -hold_margin $::env(ROUTE_HOLD_MARGIN) \
  -hold_args [list -allow_setup_violations] \
  -route_args $::all_args

# violations of the wires as they now stand, for the report and the metrics
detailed_route {*}$::all_args -check_only
