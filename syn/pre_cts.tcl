# ============================================================================
# pre_cts.tcl : port budget and reset timing around the clock tree
# ============================================================================

# ============================================================================
# Port-delay budget
# ============================================================================

# Once the tree is built, and before its hold and setup repair, the virtual
# clock clk_io gets as source latency the midpoint of this block's rising-edge
# insertion delays. A neighbouring block's flops are clocked through a tree of
# the same depth, so the port delays keep their share of the cycle relative to
# the flops they meet. The latency is set with -source because a virtual
# clock's network latency is dropped after the tree is built.
#
# The latency report without a corner gives the earliest delay at any corner
# and the latest at any corner, here the earliest flop at BC and the latest
# at WC, and one latency serves both corners. Each corner's own range is
# printed as well, because a deep tree puts the midpoint well above the BC
# delays and well below the WC delays.
proc yws_io_latency_set {} {
  # A unit without flops has no tree, and its port paths run from clk_io to
  # clk_io
  if { [llength [all_registers -clock [get_clocks clk]]] == 0 } {
    set_clock_latency -source 0 [get_clocks clk_io]
    puts "pre_cts: no clocked cells, clk_io source latency 0"
    return
  }

  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks clk]
  set text [sta::redirect_string_end]

  if { ![regexp {rise -> rise.*?\n\s*([0-9.]+)\s+([0-9.]+)\s+latency} $text -> lo hi] } {
    error "pre_cts: no rising-edge latency in the clock latency report:\n$text"
  }
  set latency [expr { ($lo + $hi) / 2.0 }]
  set_clock_latency -source $latency [get_clocks clk_io]
  puts [format "pre_cts: clk insertion delay %.1f to %.1f, clk_io source latency %.1f" \
          $lo $hi $latency]

  # Range at each corner
  foreach scene [get_scenes] {
    sta::redirect_string_begin
    report_clock_latency -clocks [get_clocks clk] -scenes $scene
    set text [sta::redirect_string_end]
    if { ![regexp {rise -> rise.*?\n\s*([0-9.]+)\s+([0-9.]+)\s+latency} $text -> lo hi] } {
      error "pre_cts: no rising-edge latency at $scene in the clock latency report:\n$text"
    }
    puts [format "pre_cts: clk insertion delay at %s %.1f to %.1f" $scene $lo $hi]
  }
}

rename clock_tree_synthesis yws_flow_clock_tree_synthesis
proc clock_tree_synthesis { args } {
  yws_flow_clock_tree_synthesis {*}$args
  yws_io_latency_set
}

# ============================================================================
# Synchronized reset, variant tops only
# ============================================================================

# Placement has buffered the synchronized reset, so the exception on the
# synchronizer is removed here and recovery, removal and the ws_env_rst_n
# output are timed by clock tree synthesis, routing and the final report.
if { [current_design] in {yws_single yws_dual} } {
  set sync_cells [get_cells -hierarchical *u_reset_sync*]
  if { [llength $sync_cells] == 0 } {
    error "pre_cts: no reset synchronizer cells found"
  }
  unset_path_exceptions -from $sync_cells

  set env_paths [find_timing_paths -to [get_ports ws_env_rst_n] -path_delay max]
  if { [llength $env_paths] == 0 } {
    error "pre_cts: ws_env_rst_n is still untimed after removing the exception"
  }
  puts "pre_cts: exception on [llength $sync_cells] synchronizer cells removed"
}
