# Timing repair on the extracted parasitics of the detailed route, as a hook after
# it. The hold fixes before the route see estimated wires only, and a large unit
# can miss hold at the fast corner by a few picoseconds on internal register paths
# once its wires are extracted.
define_process_corner -ext_model_index 0 X
repair_routed_timing -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt]
