# ============================================================================
# legalize.tcl : repair-buffer legalization reach for the flow's later steps
# ============================================================================

# Clock tree synthesis and global routing legalize their repair buffers with
# detailed_placement and no arguments, whose search reaches 500 sites and 100
# rows (about 27 um). A hold buffer on an input port is placed at its pin on
# the die edge, and where macros stand against the core edge beside that pin
# the nearest free row is farther away. Those calls therefore get the reach
# of the placement step. The flow erases DETAIL_PLACEMENT_ARGS outside
# placement, so the arguments come in YWS_LEGALIZE_ARGS.
if { ![info exists ::env(YWS_LEGALIZE_ARGS)] || $::env(YWS_LEGALIZE_ARGS) == "" } {
  error "legalize: YWS_LEGALIZE_ARGS is not set"
}

if { [info commands yws_flow_detailed_placement] == "" } {
  rename detailed_placement yws_flow_detailed_placement
  proc detailed_placement { args } {
    if { [llength $args] == 0 } {
      set args $::env(YWS_LEGALIZE_ARGS)
    }
    uplevel 1 [list yws_flow_detailed_placement {*}$args]
  }
}
puts "legalize: detailed_placement without arguments runs with $::env(YWS_LEGALIZE_ARGS)"
