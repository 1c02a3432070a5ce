# ============================================================================
# pre_cts.tcl : port budget and reset timing around the clock tree
# ============================================================================

# ============================================================================
# Port-delay budget
# ============================================================================

# Share of the cycle taken by the neighbouring blocks, as in constraints.sdc
set ::yws_io_share_max 0.30
set ::yws_io_share_min 0.05

# Range of rising-edge insertion delays, over all corners or at one scene
proc yws_clock_range { clock args } {
  sta::redirect_string_begin
  report_clock_latency -clocks $clock {*}$args
  set text [sta::redirect_string_end]
  if { ![regexp {rise -> rise.*?\n\s*([0-9.]+)\s+([0-9.]+)\s+latency} $text -> low high] } {
    error "pre_cts: no rising-edge latency in the clock latency report $args:\n$text"
  }
  return [list $low $high]
}

# Once the tree is built, and before its hold and setup repair, the port
# delays are moved from the ideal virtual clock clk_io to clk itself, taken
# at the clock pin of the flop nearest the middle of the tree at both corners.
# A neighbouring block's flops are clocked through a tree like this one, so
# every port path then sees that block's clock arrive at each corner's own
# mid-tree delay, and the 5 % and 30 % keep their share of the cycle. One
# source latency on clk_io cannot do this, because it serves both corners.
proc yws_io_budget_set {} {
  set clock [get_clocks clk]
  set_propagated_clock $clock
  estimate_parasitics -placement

  # Every clock sink shows a tree. The reference is taken among the
  # rising-edge flops, or among all sinks where there is none.
  set sinks [all_registers -clock $clock -clock_pins]
  if { [llength $sinks] == 0 } {
    puts "pre_cts: no clocked cells, port delays stay on the ideal clk_io"
    return
  }
  set candidates {}
  foreach pin [all_registers -rise_clock $clock -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if { ![string match "fake*" [get_property $cell ref_name]] } {
      lappend candidates $pin
    }
  }
  if { [llength $candidates] == 0 } {
    set candidates $sinks
  }

  # The latest arrival of a pin is its WC one, the earliest its BC one. The
  # middle at each corner is taken over the candidates' own arrivals, because
  # the latency report spans early and late arrivals of different paths.
  set wc_arrivals {}
  set bc_arrivals {}
  foreach pin $candidates {
    lappend wc_arrivals [get_property $pin arrival_max_rise]
    lappend bc_arrivals [get_property $pin arrival_min_rise]
  }
  set wc_sorted [lsort -real $wc_arrivals]
  set bc_sorted [lsort -real $bc_arrivals]
  set wc_middle [expr { ([lindex $wc_sorted 0] + [lindex $wc_sorted end]) / 2.0 }]
  set bc_middle [expr { ([lindex $bc_sorted 0] + [lindex $bc_sorted end]) / 2.0 }]

  set reference {}
  set best_distance {}
  foreach pin $candidates wc $wc_arrivals bc $bc_arrivals {
    set distance [expr { abs($wc - $wc_middle) + abs($bc - $bc_middle) }]
    if { $best_distance eq {} || $distance < $best_distance } {
      set best_distance $distance
      set reference $pin
      set reference_wc $wc
      set reference_bc $bc
    }
  }

  # Port delays from the reference pin
  set period [get_property $clock period]
  set delay_max [expr { $::yws_io_share_max * $period }]
  set delay_min [expr { $::yws_io_share_min * $period }]
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  unset_input_delay -clock [get_clocks clk_io] $inputs
  unset_output_delay -clock [get_clocks clk_io] $outputs
  set_input_delay  -clock $clock -reference_pin $reference -max $delay_max $inputs
  set_input_delay  -clock $clock -reference_pin $reference -min $delay_min $inputs
  set_output_delay -clock $clock -reference_pin $reference -max $delay_max $outputs
  set_output_delay -clock $clock -reference_pin $reference -min $delay_min $outputs

  lassign [yws_clock_range $clock -scenes WC] wc_low wc_high
  lassign [yws_clock_range $clock -scenes BC] bc_low bc_high
  puts [format "pre_cts: clk insertion delay at WC %.1f to %.1f, at BC %.1f to %.1f" \
          $wc_low $wc_high $bc_low $bc_high]
  puts [format "pre_cts: %d candidate pins, late WC arrivals %.1f to %.1f, early BC arrivals %.1f to %.1f" \
          [llength $candidates] [lindex $wc_sorted 0] [lindex $wc_sorted end] \
          [lindex $bc_sorted 0] [lindex $bc_sorted end]]
  puts [format "pre_cts: port delays from %s, clock arrival %.1f at WC and %.1f at BC" \
          [get_full_name $reference] $reference_wc $reference_bc]
}

# The hold repair after the tree legalizes its buffers as far as placement does
source [file join [file dirname [info script]] legalize.tcl]

rename clock_tree_synthesis yws_flow_clock_tree_synthesis
proc clock_tree_synthesis { args } {
  yws_flow_clock_tree_synthesis {*}$args
  yws_io_budget_set
}

# ============================================================================
# Synchronized reset, tops only
# ============================================================================

# Placement has buffered the synchronized reset, so the exception on the
# synchronizer is removed here and recovery, removal and its data paths are
# timed by clock tree synthesis, routing and the final report.
if { [current_design] in {yws_single yws_dual yws_l1} } {
  set sync_cells [get_cells -hierarchical *u_reset_sync*]
  if { [llength $sync_cells] == 0 } {
    error "pre_cts: no reset synchronizer cells found"
  }
  unset_path_exceptions -from $sync_cells

  set reset_paths [find_timing_paths -from $sync_cells -path_delay max]
  if { [llength $reset_paths] == 0 } {
    error "pre_cts: no path from the reset synchronizer is timed after removing the exception"
  }
  puts "pre_cts: exception on [llength $sync_cells] synchronizer cells removed"
}
