# ============================================================================
# constraints.sdc : clock, port and reset constraints for Yucay-WS
# ============================================================================

# ============================================================================
# Clock
# ============================================================================

set clk_period     2200
set clk_port_name  clk

create_clock -name clk -period $clk_period [get_ports $clk_port_name]

# ============================================================================
# Ports
# ============================================================================

set clk_port        [get_ports $clk_port_name]
set data_inputs     [lsearch -inline -all -not -exact [all_inputs] $clk_port]

# Port delays are taken from a virtual clock that stands for the neighbouring
# blocks' flops. Those flops sit behind a clock tree like this block's, so
# once the tree is built the layout flow takes the delays from the clock pin
# of a flop in the middle of this block's tree (syn/pre_cts.tcl). Until then
# both clocks are ideal.
create_clock -name clk_io -period $clk_period

# Neighbouring blocks use 30 % of the cycle at most and at least 5 %, leaving 70 % here
set io_delay_max    [expr {0.30 * $clk_period}]
set io_delay_min    [expr {0.05 * $clk_period}]

set_input_delay  -clock clk_io -max $io_delay_max $data_inputs
set_input_delay  -clock clk_io -min $io_delay_min $data_inputs
set_output_delay -clock clk_io -max $io_delay_max [all_outputs]
set_output_delay -clock clk_io -min $io_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load         4.0                                [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# The exceptions apply to the variant tops and the L1 top only. A unit laid out on its own
# is reset from a synchronized net, so its rst_n port is an ordinary input
# with the port delays above, and recovery and removal are timed from it.
if { [current_design] in {yws_single yws_dual yws_l1} } {

  # rst_n is a static asynchronous reset whose release passes through
  # yws_reset_sync, so no path from the port is timed.
  set_false_path -from [get_ports rst_n]

  # The synchronized reset is one unbuffered net to every flop and to its
  # data loads until it is buffered, so the mapped netlist leaves its paths
  # out. syn/synth.sh removes this exception once repair_design has buffered
  # the net, and the layout flow before clock tree synthesis (pre_cts.tcl),
  # so recovery, removal and the data paths are timed from there.
  set_false_path -from [get_cells -hierarchical *u_reset_sync*]
}
