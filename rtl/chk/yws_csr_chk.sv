// ============================================================================
// yws_csr_chk.sv : APB protocol and log counter checks
// ============================================================================

module yws_csr_chk #(
    parameter int NUM_COUNTERS = 9
) (
    input logic clk,
    input logic rst_n,

    // APB3
    input logic        apb_ws_psel_x,
    input logic        apb_ws_penable_x,
    input logic        apb_ws_pwrite_x,
    input logic [11:0] apb_ws_paddr_x,
    input logic [31:0] apb_ws_pwdata_x,
    input logic [31:0] ws_apb_prdata_x,
    input logic        ws_apb_pready_x,
    input logic        ws_apb_pslverr_x,

    // Internal state
    input logic                          fault_clear,
    input logic [            31:0]       fault_count_q,
    input logic                          count_clear,
    input logic                          count_on_q,
    input logic [NUM_COUNTERS-1:0][31:0] counter_q,
    input logic                          perr_clear_q,
    input logic [            31:0]       perr_info_q
);

  logic apb_setup;
  logic apb_access;

  assign apb_setup  = apb_ws_psel_x && !apb_ws_penable_x;
  assign apb_access = apb_ws_psel_x && apb_ws_penable_x;

  // ==========================================================================
  // APB3 protocol
  // ==========================================================================

  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!rst_n) apb_ws_penable_x |-> apb_ws_psel_x)
  else $error("PENABLE without PSEL");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(apb_access) |-> $past(apb_setup))
  else $error("APB access phase without a setup cycle");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_access)
  else $error("APB setup not followed by access");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> ($stable(
      apb_ws_paddr_x
  ) && $stable(
      apb_ws_pwrite_x
  ) && $stable(
      apb_ws_pwdata_x
  )))
  else $error("APB request changed between setup and access");

  a_pready_high :
  assert property (@(posedge clk) disable iff (!rst_n) ws_apb_pready_x)
  else $error("PREADY low out of reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) ws_apb_pslverr_x |-> apb_access)
  else $error("PSLVERR outside an access phase");

  a_prdata_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ws_apb_prdata_x != '0) |-> (apb_access && !apb_ws_pwrite_x))
  else $error("PRDATA driven outside a read access");

  // ==========================================================================
  // Fault log
  // ==========================================================================

  a_fault_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((fault_count_q == '1) && !fault_clear) |=> (fault_count_q == '1))
  else $error("fault count wrapped");

  a_perr_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((perr_info_q[15:0] == '1) && !perr_clear_q) |=> (perr_info_q[15:0] == '1))
  else $error("protocol error count wrapped");

  // ==========================================================================
  // Counters
  // ==========================================================================

  a_counters_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (!count_on_q && !count_clear) |=> $stable(
      counter_q
  ))
  else $error("a counter moved while counting was off");

  a_counters_clear :
  assert property (@(posedge clk) disable iff (!rst_n) count_clear |=> (counter_q == '0))
  else $error("a counter was not cleared by COUNT_CLEAR");

endmodule

bind yws_csr yws_csr_chk #(.NUM_COUNTERS(NUM_COUNTERS)) u_chk (.*);
