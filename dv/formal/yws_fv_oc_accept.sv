// ============================================================================
// yws_fv_oc_accept.sv : LDST accept FIFO proof harness
// ============================================================================

module yws_fv_oc_accept
  import yws_pkg::*;
#(
    parameter  int NUM_CU  = 4,
    localparam int CU_W    = $clog2(NUM_CU),
    localparam int COUNT_W = CU_W + 1,
    localparam int TALLY_W = COUNT_W + 2
) (
    input logic              clk,
    input logic              ldst_ws_accept_valid_d,
    input mask_t             ldst_ws_reject_mask_d,
    input logic              push_valid_x,
    input logic [NUM_CU-1:0] push_unit_x,
    input logic              track_start
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                    ws_ldst_accept_ready_d;
  logic [  NUM_CU-1:0]     accept_unit_x;
  logic                    accept_empty_x;
  mask_t                   accept_reject_x;
  logic                    accept_none_x;
  logic [ COUNT_W-1:0]     accept_count_x;

  yws_oc_accept #(
      .NUM_CU(NUM_CU)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ldst_ws_accept_valid_d(ldst_ws_accept_valid_d),
      .ws_ldst_accept_ready_d(ws_ldst_accept_ready_d),
      .ldst_ws_reject_mask_d (ldst_ws_reject_mask_d),
      .push_valid_x          (push_valid_x),
      .push_unit_x           (push_unit_x),
      .accept_unit_x         (accept_unit_x),
      .accept_empty_x        (accept_empty_x),
      .accept_reject_x       (accept_reject_x),
      .accept_none_x         (accept_none_x),
      .accept_count_x        (accept_count_x)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // A unit has at most one LDST request outstanding
  logic [NUM_CU-1:0] outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q & ~accept_unit_x) | (push_valid_x ? push_unit_x : '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (push_valid_x) begin
        assume ((push_unit_x != '0) && ((push_unit_x & (push_unit_x - 1'b1)) == '0));
        assume ((push_unit_x & outstanding_q) == '0);
      end
    end
  end

  // ==========================================================================
  // Tallies and tracked request
  // ==========================================================================

  logic               pop;
  logic [TALLY_W-1:0] push_tally_q;
  logic [TALLY_W-1:0] pop_tally_q;
  logic [TALLY_W-1:0] held;
  logic               track_push;
  logic               tracked_q;
  logic [ NUM_CU-1:0] tracked_unit_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [COUNT_W-1:0] ahead_now;

  assign pop       = |accept_unit_x;
  assign held      = push_tally_q - pop_tally_q;
  assign ahead_now = COUNT_W'(held) - COUNT_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_tally_q <= '0;
      pop_tally_q  <= '0;
    end else begin
      push_tally_q <= push_tally_q + TALLY_W'(push_valid_x);
      pop_tally_q  <= pop_tally_q + TALLY_W'(pop);
    end
  end

  assign track_push = push_valid_x && track_start && !tracked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
    end else if (track_push) begin
      tracked_q <= 1'b1;
      ahead_q   <= ahead_now;
    end else if (tracked_q && pop) begin
      tracked_q <= ahead_q != '0;
      ahead_q   <= ahead_q - 1'b1;
    end
    if (track_push) begin
      tracked_unit_q <= push_unit_x;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      a_fv_accept_count : assert (held == TALLY_W'(accept_count_x));
      a_fv_accept_level : assert (int'(accept_count_x) <= NUM_CU);
      a_fv_accept_full_empty :
      assert (!((accept_count_x == '0) && (int'(accept_count_x) == NUM_CU)));
      if (push_valid_x) begin
        a_fv_accept_push_room : assert (int'(accept_count_x) < NUM_CU || pop);
      end
      a_fv_accept_one_unit : assert ((accept_unit_x & (accept_unit_x - 1'b1)) == '0);
      a_fv_accept_outstanding : assert ((accept_unit_x & ~outstanding_q) == '0);
      if (tracked_q && (ahead_q == '0) && pop) begin
        a_fv_accept_order : assert (accept_unit_x == tracked_unit_q);
      end
    end
  end

endmodule
