// ============================================================================
// yws_l1_csr_chk.sv : L1 APB protocol, error log and interrupt checks
// ============================================================================

module yws_l1_csr_chk
  import yws_l1_pkg::*;
#(
    parameter int NUM_COUNTERS = 31,
    parameter int EVENT_W      = 3
) (
    input logic clk,
    input logic rst_n,

    // APB3
    input logic        apb_l1_psel_x,
    input logic        apb_l1_penable_x,
    input logic        apb_l1_pwrite_x,
    input logic [11:0] apb_l1_paddr_x,
    input logic [31:0] apb_l1_pwdata_x,
    input logic [31:0] l1_apb_prdata_x,
    input logic        l1_apb_pready_x,
    input logic        l1_apb_pslverr_x,

    // Error interrupt
    input logic l1_irq_error_x,

    // Errors
    input logic      req_csr_error_valid_a,
    input l1_error_t req_csr_error_a,
    input logic      tag_csr_error_valid_t2,
    input l1_error_t tag_csr_error_t2,
    input logic      mem_csr_error_valid_m,
    input l1_error_t mem_csr_error_m,

    // Internal state
    input logic                                      count_clear,
    input logic                                      error_clear,
    input logic                                      error_valid_q,
    input l1_error_t                                 error_log_q,
    input counter_t  [NUM_COUNTERS-1:0]              counter_q,
    input logic      [NUM_COUNTERS-1:0][EVENT_W-1:0] increment
);

  logic apb_setup;
  logic apb_access;
  logic error_any;

  assign apb_setup  = apb_l1_psel_x && !apb_l1_penable_x;
  assign apb_access = apb_l1_psel_x && apb_l1_penable_x;
  assign error_any  = req_csr_error_valid_a || tag_csr_error_valid_t2 || mem_csr_error_valid_m;

  // ==========================================================================
  // APB3 protocol
  // ==========================================================================

  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!rst_n) apb_l1_penable_x |-> apb_l1_psel_x)
  else $error("PENABLE without PSEL");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(apb_access) |-> $past(apb_setup))
  else $error("APB access phase without a setup cycle");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_access)
  else $error("APB setup not followed by access");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> ($stable(
      apb_l1_paddr_x
  ) && $stable(
      apb_l1_pwrite_x
  ) && $stable(
      apb_l1_pwdata_x
  )))
  else $error("APB request changed between setup and access");

  a_penable_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_access && l1_apb_pready_x |=> !apb_l1_penable_x)
  else $error("PENABLE held after a completed access");

  a_pready_high :
  assert property (@(posedge clk) disable iff (!rst_n) l1_apb_pready_x)
  else $error("PREADY low out of reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) l1_apb_pslverr_x |-> apb_access)
  else $error("PSLVERR outside an access phase");

  a_prdata_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (l1_apb_prdata_x != '0) |-> (apb_access && !apb_l1_pwrite_x))
  else $error("PRDATA driven outside a read access");

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> (!l1_apb_pready_x && !l1_irq_error_x))
  else $error("PREADY or interrupt high in reset");

  // ==========================================================================
  // Error log
  // ==========================================================================

  a_log_takes_error :
  assert property (@(posedge clk) disable iff (!rst_n) error_any |=> error_valid_q)
  else $error("an error left the log empty");

  a_log_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    (error_valid_q && !error_clear) |=> (error_valid_q && $stable(
      error_log_q
  )))
  else $error("the error log changed without a clear");

  a_log_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    (error_clear && !error_any) |=> !error_valid_q)
  else $error("the error log survived a clear");

  a_log_request_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((!error_valid_q || error_clear) && req_csr_error_valid_a)
    |=> (error_log_q == $past(
      req_csr_error_a
  )))
  else $error("a request error was not logged first");

  a_log_lookup_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((!error_valid_q || error_clear) && !req_csr_error_valid_a && tag_csr_error_valid_t2)
    |=> (error_log_q == $past(
      tag_csr_error_t2
  )))
  else $error("a lookup error was not logged before a memory error");

  a_log_memory_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((!error_valid_q || error_clear) && !req_csr_error_valid_a && !tag_csr_error_valid_t2
     && mem_csr_error_valid_m)
    |=> (error_log_q == $past(
      mem_csr_error_m
  )))
  else $error("a memory error was not logged");

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) l1_irq_error_x == error_valid_q)
  else $error("interrupt differs from the log valid bit");

  a_irq_rises_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(l1_irq_error_x) |-> $past(error_any))
  else $error("interrupt rose without an error");

  // ==========================================================================
  // Counters
  // ==========================================================================

  a_error_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_csr_error_valid_a |-> (increment[req_csr_error_a.cause] != '0))
    and (tag_csr_error_valid_t2 |-> (increment[tag_csr_error_t2.cause] != '0))
    and (mem_csr_error_valid_m |-> (increment[mem_csr_error_m.cause] != '0)))
  else $error("an error was not counted");

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    a_counter_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      count_clear |=> (counter_q[i] == counter_t'($past(
        increment[i]
    ))))
    else $error("counter %0d not cleared by CTRL", i);

    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n) !count_clear |=> (counter_q[i] == ($past(
        counter_q[i]
    ) + counter_t'($past(
        increment[i]
    )))))
    else $error("counter %0d did not step by its increment", i);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_error_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
    tag_csr_error_valid_t2 && tag_csr_error_t2.cause == ERROR_FILL);

  c_error_fill_protocol :
  cover property (@(posedge clk) disable iff (!rst_n)
    tag_csr_error_valid_t2 && tag_csr_error_t2.cause == ERROR_FILL_PROTOCOL);

  c_error_ack_protocol :
  cover property (@(posedge clk) disable iff (!rst_n)
    mem_csr_error_valid_m && mem_csr_error_m.cause == ERROR_ACK_PROTOCOL);

  c_error_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
    mem_csr_error_valid_m && mem_csr_error_m.cause == ERROR_ACK);

  c_errors_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(
      {req_csr_error_valid_a, tag_csr_error_valid_t2, mem_csr_error_valid_m}
  ) >= 2);

  c_error_during_clear :
  cover property (@(posedge clk) disable iff (!rst_n) error_clear && error_any);

  c_count_during_clear :
  cover property (@(posedge clk) disable iff (!rst_n) count_clear && increment != '0);

  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && l1_apb_pslverr_x);

endmodule

bind yws_l1_csr yws_l1_csr_chk #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .EVENT_W     (EVENT_W)
) u_chk (.*);
