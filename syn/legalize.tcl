# ============================================================================
# legalize.tcl : the flow's legalizer calls search as far as placement's
# ============================================================================
# Clock tree synthesis and global routing legalize their repair buffers with
# detailed_placement and no arguments, whose search reaches 500 sites and 100
# rows (about 27 um). A hold buffer on an input port is placed at its pin, on
# the die edge, and where a macro stands against the core edge beside that
# pin the nearest free row is farther away. Those calls therefore get the
# displacement that the placement step is given in DETAIL_PLACEMENT_ARGS.
if { [info commands yws_flow_detailed_placement] == ""
     && [info exists ::env(DETAIL_PLACEMENT_ARGS)]
     && $::env(DETAIL_PLACEMENT_ARGS) != "" } {
  rename detailed_placement yws_flow_detailed_placement
  proc detailed_placement { args } {
    if { [llength $args] == 0 } {
      set args $::env(DETAIL_PLACEMENT_ARGS)
    }
    uplevel 1 [list yws_flow_detailed_placement {*}$args]
  }
}
