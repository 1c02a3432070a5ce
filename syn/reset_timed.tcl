# ============================================================================
# reset_timed.tcl : time the synchronized reset after placement
# ============================================================================

# Placement has buffered the synchronized reset, so the exception on the
# synchronizer is removed here and recovery, removal and the ws_env_rst_n
# output are timed by clock tree synthesis, routing and the final report.
set sync_cells [get_cells -hierarchical *u_reset_sync*]
if { [llength $sync_cells] == 0 } {
  error "reset_timed: no reset synchronizer cells found"
}
unset_path_exceptions -from $sync_cells

set env_paths [find_timing_paths -to [get_ports ws_env_rst_n] -path_delay max]
if { [llength $env_paths] == 0 } {
  error "reset_timed: ws_env_rst_n is still untimed after removing the exception"
}
puts "reset_timed: exception on [llength $sync_cells] synchronizer cells removed"
