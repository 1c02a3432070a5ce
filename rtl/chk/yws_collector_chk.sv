// ============================================================================
// yws_collector_chk.sv : collector handshake and invariant assertions
// ============================================================================

module yws_collector_chk
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED    = 1,
    parameter  int NUM_BANKS    = 4,
    parameter  int NUM_CU       = 8,
    localparam int FIFO_COUNT_W = $clog2(NUM_CU) + 1
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic    [NUM_SCHED-1:0] sch_oc_alloc_valid_i,
    input logic    [NUM_SCHED-1:0] oc_sch_cu_available_i,
    input logic    [NUM_SCHED-1:0] oc_sch_cu_spare_i,
    input logic    [NUM_SCHED-1:0] oc_sch_cu_hint_i,
    input logic    [NUM_BANKS-1:0] wb_oc_urgent_c1,
    input logic    [NUM_BANKS-1:0] oc_wb_read_grant_c1,
    input logic    [NUM_BANKS-1:0] oc_rf_read_valid_c1,
    input logic    [NUM_SCHED-1:0] ws_alu_valid_d,
    input logic    [NUM_SCHED-1:0] ws_sfu_valid_d,
    input logic    [NUM_SCHED-1:0] ws_ldst_valid_d,
    input logic    [NUM_SCHED-1:0] ldst_ws_accept_valid_d,
    input logic    [NUM_SCHED-1:0] ws_ldst_accept_ready_d,
    input logic    [NUM_SCHED-1:0] oc_rs_branch_valid_d,
    input logic    [NUM_SCHED-1:0] rs_oc_branch_ready_d,
    input branch_t [NUM_SCHED-1:0] oc_rs_branch_d,

    // Unit state
    input logic  [NUM_CU-1:0]                unit_valid_x,
    input warp_t [NUM_CU-1:0]                unit_warp_x,
    input logic  [NUM_CU-1:0][NUM_SCHED-1:0] unit_port_x,
    input logic  [NUM_CU-1:0]                unit_ready_x,
    input logic  [NUM_CU-1:0]                unit_wait_x,
    input logic  [NUM_CU-1:0]                unit_free_x,
    input logic  [NUM_CU-1:0]                unit_leaving_x,
    input logic  [NUM_CU-1:0][   NUM_CU-1:0] age_older_x,
    input logic  [NUM_CU-1:0][  NUM_SRC-1:0] unit_pending_c1,
    input logic  [NUM_CU-1:0][  NUM_SRC-1:0] arb_grant_c1,
    input logic  [NUM_CU-1:0][  NUM_SRC-1:0] unit_fill_c3,

    // Allocation, dispatch and accept
    input logic [NUM_SCHED-1:0][      NUM_CU-1:0]               alloc_unit_x,
    input logic [NUM_SCHED-1:0][      NUM_CU-1:0]               move_unit_x,
    input logic [NUM_SCHED-1:0][   NUM_PIPES-1:0]               move_pipe_x,
    input logic [NUM_SCHED-1:0][      NUM_CU-1:0]               accept_unit_x,
    input logic [NUM_SCHED-1:0]                                 accept_none_x,
    input logic [NUM_SCHED-1:0][   NUM_PIPES-1:0][CREDIT_W-1:0] credit_count_x,
    input logic [NUM_SCHED-1:0][FIFO_COUNT_W-1:0]               accept_count_x,

    // Registered unit counts
    input logic [NUM_SCHED-1:0][4:0] alloc_held_x,
    input logic [          4:0]      alloc_free_x,

    // Counters
    input logic [NUM_SCHED-1:0][4:0] oc_cr_held_x
);

  // ==========================================================================
  // Derived state
  // ==========================================================================

  localparam logic [FIFO_COUNT_W-1:0] HELD_CAP = FIFO_COUNT_W'(unsigned'(MAX_CU_PER_SCHED_DUAL));
  localparam logic [FIFO_COUNT_W-1:0] FIFO_SIZE = FIFO_COUNT_W'(unsigned'(NUM_CU));
  localparam int HELD_MAX = (NUM_SCHED == 2 && MAX_CU_PER_SCHED_DUAL < NUM_CU) ?
      MAX_CU_PER_SCHED_DUAL : NUM_CU;
  localparam logic [4:0] HELD_LIMIT = 5'(unsigned'(HELD_MAX));

  logic [NUM_SCHED-1:0][FIFO_COUNT_W-1:0] waiting_x;
  logic [NUM_SCHED-1:0][FIFO_COUNT_W-1:0] held_x;
  logic [   NUM_CU-1:0]                   older_same_warp_x;
  logic [NUM_SCHED-1:0][      NUM_CU-1:0] port_unit_x;

  always_comb begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      waiting_x[p] = '0;
      held_x[p]    = '0;
      for (int u = 0; u < NUM_CU; u++) begin
        waiting_x[p] = waiting_x[p] + FIFO_COUNT_W'(unit_wait_x[u] & unit_port_x[u][p]);
        held_x[p]    = held_x[p] + FIFO_COUNT_W'(unit_valid_x[u] & unit_port_x[u][p]);
        port_unit_x[p][u] = unit_port_x[u][p];
      end
    end
    for (int u = 0; u < NUM_CU; u++) begin
      older_same_warp_x[u] = 1'b0;
      for (int j = 0; j < NUM_CU; j++) begin
        older_same_warp_x[u] = older_same_warp_x[u]
                             | (age_older_x[u][j] & unit_valid_x[j] & (unit_warp_x[j] == unit_warp_x[u]));
      end
    end
  end

  // Offer rule from registered state, with the tie turn tracked here
  int                   free_count_x;
  logic [NUM_SCHED-1:0] expected_offer_x;
  logic                 tie_turn_q;
  logic                 tie_step_x;

  always_comb begin
    free_count_x = $countones(~unit_valid_x);
    tie_step_x   = 1'b0;
    if (NUM_SCHED == 1) begin
      expected_offer_x = NUM_SCHED'(free_count_x != 0);
    end else begin
      for (int p = 0; p < NUM_SCHED; p++) begin
        int mine;
        int other;
        mine = int'(held_x[p]);
        other = int'(held_x[NUM_SCHED-1-p]);
        expected_offer_x[p] = free_count_x != 0 && mine < MAX_CU_PER_SCHED_DUAL
                            && (free_count_x >= 2 || mine < other
                                || (mine == other && tie_turn_q == (p != 0)));
      end
      tie_step_x = free_count_x == 1 && held_x[0] == held_x[NUM_SCHED-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tie_turn_q <= 1'b0;
    end else if (tie_step_x) begin
      tie_turn_q <= !tie_turn_q;
    end
  end

  // The reset is sampled by every disable iff below, which Verilator takes
  // for a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // Register-file reads
  // ==========================================================================

  a_grant_not_urgent :
  assert property (@(posedge clk) disable iff (!rst_n)~|(oc_wb_read_grant_c1 & wb_oc_urgent_c1))
  else $error("collector: read granted on a bank with an urgent write");

  a_grant_pending :
  assert property (@(posedge clk) disable iff (!rst_n)~|(arb_grant_c1 & ~unit_pending_c1))
  else $error("collector: read granted to a source that is not pending");

  // Grants and read requests kept in flops for the C2 and C3 checks. The
  // read request flops copy those of the register file banks.
  logic [   NUM_CU-1:0][NUM_SRC-1:0] grant_c2_q;
  logic [   NUM_CU-1:0][NUM_SRC-1:0] grant_c3_q;
  logic [NUM_BANKS-1:0]              read_grant_c2_q;
  logic [NUM_BANKS-1:0]              read_valid_c2_q;
  row_t [NUM_BANKS-1:0]              read_row_c2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_c2_q      <= '0;
      grant_c3_q      <= '0;
      read_grant_c2_q <= '0;
      read_valid_c2_q <= '0;
    end else begin
      grant_c2_q      <= arb_grant_c1;
      grant_c3_q      <= grant_c2_q;
      read_grant_c2_q <= oc_wb_read_grant_c1;
      read_valid_c2_q <= oc_rf_read_valid_c1;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_read_row
    always_ff @(posedge clk) begin
      if (oc_rf_read_valid_c1[b]) begin
        read_row_c2_q[b] <= yws_collector.oc_rf_read_row_c1[b];
      end
    end
  end

  a_read_request_grant :
  assert property (@(posedge clk) disable iff (!rst_n) oc_rf_read_valid_c1 == oc_wb_read_grant_c1)
  else $error("collector: RAM read request differs from the read grant");

  // A granted source is latched in C3, and a unit latches data only for a
  // read it was granted two cycles before.
  a_grant_latched_c3 :
  assert property (@(posedge clk) disable iff (!rst_n)~|(grant_c3_q & ~unit_fill_c3))
  else $error("collector: granted read not latched two cycles after its grant");

  for (genvar u = 0; u < NUM_CU; u++) begin : g_fill
    a_fill_granted :
    assert property (@(posedge clk) disable iff (!rst_n) |unit_fill_c3[u] |-> |grant_c3_q[u])
    else $error("collector: unit %0d latched data without a grant two cycles before", u);

    a_fill_valid_unit :
    assert property (@(posedge clk) disable iff (!rst_n) |unit_fill_c3[u] |-> unit_valid_x[u])
    else $error("collector: unit %0d latched data while free", u);
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================

  if (NUM_SCHED == 2) begin : g_dual
    a_alloc_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)~|(alloc_unit_x[0] & alloc_unit_x[1]))
    else $error("collector: one unit allocated to both schedulers");
  end

  // The offer reads counts kept in registers, which must match a recount of
  // the unit state in every cycle
  a_free_registered :
  assert property (@(posedge clk) disable iff (!rst_n) int'(alloc_free_x) == free_count_x)
  else $error("collector: free count register %0d, units free %0d", alloc_free_x, free_count_x);

  for (genvar p = 0; p < NUM_SCHED; p++) begin : g_sched
    a_held_registered :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_held_x[p] == 5'(held_x[p]))
    else
      $error(
          "collector: scheduler %0d held count register %0d, units held %0d",
          p,
          alloc_held_x[p],
          held_x[p]
      );

    a_alloc_when_available :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_oc_alloc_valid_i[p] |-> oc_sch_cu_available_i[p])
    else $error("collector: scheduler %0d allocated without an available unit", p);

    a_alloc_taken :
    assert property (@(posedge clk) disable iff (!rst_n) sch_oc_alloc_valid_i[p] |-> $onehot(
        alloc_unit_x[p]
    ))
    else $error("collector: allocation of scheduler %0d did not take exactly one unit", p);

    // Allocation reads registered occupancy only, so a unit freed in this
    // cycle is not taken before the next one.
    a_alloc_free_unit :
    assert property (@(posedge clk) disable iff (!rst_n)~|(alloc_unit_x[p] & unit_valid_x))
    else $error("collector: scheduler %0d allocated a unit that is still valid", p);

    a_alloc_not_freed_now :
    assert property (@(posedge clk) disable iff (!rst_n)~|(alloc_unit_x[p] & unit_free_x))
    else $error("collector: scheduler %0d took a unit in the cycle it was freed", p);

    a_offer_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      oc_sch_cu_available_i[p] |-> |(~unit_valid_x))
    else $error("collector: scheduler %0d offered a unit with none free", p);

    a_offer_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      oc_sch_cu_available_i[p] == expected_offer_x[p])
    else $error("collector: scheduler %0d offer %b against the rule", p, oc_sch_cu_available_i[p]);

    a_spare_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
      oc_sch_cu_spare_i[p] |-> oc_sch_cu_available_i[p] && free_count_x >= 2)
    else $error("collector: scheduler %0d spare hint with fewer than two free units", p);

    a_hint_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
      oc_sch_cu_hint_i[p] |-> oc_sch_cu_available_i[p] || |unit_leaving_x)
    else $error("collector: scheduler %0d unit hint with no unit free or leaving", p);

    if (NUM_SCHED == 2) begin : g_cap
      a_held_cap :
      assert property (@(posedge clk) disable iff (!rst_n) held_x[p] <= HELD_CAP)
      else $error("collector: scheduler %0d holds %0d units", p, held_x[p]);
    end

    // ========================================================================
    // Occupancy counter
    // ========================================================================

    a_held_count :
    assert property (@(posedge clk) disable iff (!rst_n) oc_cr_held_x[p] == 5'(held_x[p]))
    else
      $error(
          "collector: scheduler %0d occupancy %0d, units held %0d", p, oc_cr_held_x[p], held_x[p]
      );

    a_held_limit :
    assert property (@(posedge clk) disable iff (!rst_n) oc_cr_held_x[p] <= HELD_LIMIT)
    else $error("collector: scheduler %0d occupancy %0d over the limit", p, oc_cr_held_x[p]);

    // ========================================================================
    // Dispatch
    // ========================================================================

    a_dispatch_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {ws_alu_valid_d[p], ws_sfu_valid_d[p], ws_ldst_valid_d[p]}
    ))
    else $error("collector: port %0d dispatched to two pipes", p);

    a_move_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(move_unit_x[p]))
    else $error("collector: port %0d moved two units", p);

    a_move_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      ~|(move_unit_x[p] & ~(unit_ready_x & port_unit_x[p])))
    else $error("collector: port %0d moved a unit that was not its own ready unit", p);

    a_move_not_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)~|(move_unit_x[p] & unit_wait_x))
    else $error("collector: port %0d moved a unit waiting for its accept", p);

    for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
      a_credit_never_negative :
      assert property (@(posedge clk) disable iff (!rst_n)
        move_pipe_x[p][pipe] |-> credit_count_x[p][pipe] != '0)
      else $error("collector: port %0d pipe %0d dispatched without a credit", p, pipe);
    end

    // ========================================================================
    // LDST accept
    // ========================================================================

    a_one_request_per_unit :
    assert property (@(posedge clk) disable iff (!rst_n) accept_count_x[p] == waiting_x[p])
    else
      $error(
          "collector: port %0d has %0d requests outstanding for %0d waiting units",
          p,
          accept_count_x[p],
          waiting_x[p]
      );

    a_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) accept_count_x[p] <= FIFO_SIZE)
    else $error("collector: port %0d accept FIFO overflow", p);

    a_accept_waiting_unit :
    assert property (@(posedge clk) disable iff (!rst_n)~|(accept_unit_x[p] & ~unit_wait_x))
    else $error("collector: port %0d accept answered a unit that was not waiting", p);

    a_accept_ready :
    assert property (@(posedge clk) disable iff (!rst_n) ws_ldst_accept_ready_d[p])
    else $error("collector: port %0d accept not ready out of reset", p);

    a_accept_none :
    assert property (@(posedge clk) disable iff (!rst_n)
      ldst_ws_accept_valid_d[p] && ws_ldst_accept_ready_d[p] && accept_count_x[p] == '0
        && !move_pipe_x[p][UNIT_LDST] |=> accept_none_x[p])
    else $error("collector: port %0d accept with nothing outstanding not reported", p);

    // ========================================================================
    // Branch resolver
    // ========================================================================

    a_branch_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      oc_rs_branch_valid_d[p] && !rs_oc_branch_ready_d[p]
        |=> oc_rs_branch_valid_d[p] && $stable(
        oc_rs_branch_d[p]
    ))
    else $error("collector: port %0d branch dropped before ready", p);
  end

  // ==========================================================================
  // Warp order
  // ==========================================================================

  for (genvar u = 0; u < NUM_CU; u++) begin : g_unit
    logic moving_x;

    always_comb begin
      moving_x = 1'b0;
      for (int p = 0; p < NUM_SCHED; p++) begin
        moving_x = moving_x | move_unit_x[p][u];
      end
    end

    a_warp_order :
    assert property (@(posedge clk) disable iff (!rst_n) moving_x |-> !older_same_warp_x[u])
    else
      $error("collector: unit %0d dispatched behind an older unit of warp %0d", u, unit_warp_x[u]);

    a_port_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) unit_valid_x[u] |-> $onehot(
        unit_port_x[u]
    ))
    else $error("collector: unit %0d belongs to no single port", u);

    for (genvar k = 0; k < NUM_SRC; k++) begin : g_source
      a_bank_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) unit_pending_c1[u][k] |-> $onehot(
          yws_collector.unit_bank_x[u][k]
      ))
      else $error("collector: unit %0d source %0d reads no single bank", u, k);
    end
  end

  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Upward references reach unit signals outside the checker ports, so the
  // port list stays as it is.
  localparam int COVER_PASS_W = $clog2(NUM_LANES) + 1;

  logic  [NUM_SCHED-1:0][   NUM_PIPES-1:0][CREDIT_W-1:0] cover_credit_q;
  logic  [   NUM_CU-1:0][COVER_PASS_W-1:0]               cover_pass_q;
  logic  [NUM_SCHED-1:0]                                 cover_accept_fire;
  mask_t [NUM_SCHED-1:0]                                 cover_accept_mask;
  logic  [NUM_SCHED-1:0][COVER_PASS_W-1:0]               cover_accept_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_credit_q <= '0;
    end else begin
      cover_credit_q <= credit_count_x;
    end
  end

  // Requested mask and pass count of the unit an accept response frees or
  // replays, in the cycle the response leaves the accept register
  always_comb begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      cover_accept_fire[p] = |accept_unit_x[p];
      cover_accept_mask[p] = '0;
      cover_accept_pass[p] = '0;
      for (int u = 0; u < NUM_CU; u++) begin
        if (accept_unit_x[p][u]) begin
          cover_accept_mask[p] = cover_accept_mask[p] | yws_collector.unit_payload_x[u].mask;
          cover_accept_pass[p] = cover_accept_pass[p] | cover_pass_q[u];
        end
      end
    end
  end

  // Passes of a request that started with all lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_pass_q <= '0;
    end else begin
      for (int p = 0; p < NUM_SCHED; p++) begin
        for (int u = 0; u < NUM_CU; u++) begin
          if (cover_accept_fire[p] && accept_unit_x[p][u]) begin
            if (yws_collector.accept_reject_x[p] == '0) begin
              cover_pass_q[u] <= '0;
            end else if (cover_accept_mask[p] == '1) begin
              cover_pass_q[u] <= COVER_PASS_W'(1);
            end else if (cover_pass_q[u] != '0) begin
              cover_pass_q[u] <= cover_pass_q[u] + COVER_PASS_W'(1);
            end
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_SCHED; p++) begin : g_cover_port
    c_credit_out_alu :
    cover property (@(posedge clk) disable iff (!rst_n)
      cover_credit_q[p][UNIT_ALU] != '0 && credit_count_x[p][UNIT_ALU] == '0);

    c_credit_out_sfu :
    cover property (@(posedge clk) disable iff (!rst_n)
      cover_credit_q[p][UNIT_SFU] != '0 && credit_count_x[p][UNIT_SFU] == '0);

    c_credit_out_ldst :
    cover property (@(posedge clk) disable iff (!rst_n)
      cover_credit_q[p][UNIT_LDST] != '0 && credit_count_x[p][UNIT_LDST] == '0);

    c_reject_whole_mask :
    cover property (@(posedge clk) disable iff (!rst_n)
      cover_accept_fire[p] && cover_accept_mask[p] != '0 &&
      yws_collector.accept_reject_x[p] == cover_accept_mask[p]);

    c_reject_all_lanes :
    cover property (@(posedge clk) disable iff (!rst_n)
      cover_accept_fire[p] && yws_collector.accept_reject_x[p] == '1);

    // Last of 32 passes, one lane accepted per pass
    c_replay_all_lanes :
    cover property (@(posedge clk) disable iff (!rst_n)
      cover_accept_fire[p] && yws_collector.accept_reject_x[p] == '0 &&
      cover_accept_pass[p] == COVER_PASS_W'(NUM_LANES - 1));
  end

  c_urgent_beats_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    |(wb_oc_urgent_c1 & yws_collector.arb_conflict_c1));

  c_perr_accept_none :
  cover property (@(posedge clk) disable iff (!rst_n)
    yws_collector.oc_cr_perr_valid_x && yws_collector.oc_cr_perr_x == PERR_ACCEPT_NONE);

  c_perr_credit_over :
  cover property (@(posedge clk) disable iff (!rst_n)
    yws_collector.oc_cr_perr_valid_x && yws_collector.oc_cr_perr_x == PERR_CREDIT_OVER);

  // The last free unit is offered to one scheduler only, so the contest is
  // taken as an allocation with one free unit and both schedulers below cap.
  // Units are offered from registered state, where a free unit is one that
  // is not valid.
  if (NUM_SCHED == 2) begin : g_cover_dual
    localparam logic [4:0] COVER_CAP = 5'(MAX_CU_PER_SCHED_DUAL);

    c_dual_contested_unit :
    cover property (@(posedge clk) disable iff (!rst_n)
      |sch_oc_alloc_valid_i && free_count_x == 1 &&
      oc_cr_held_x[0] < COVER_CAP && oc_cr_held_x[1] < COVER_CAP);

    c_dual_held_cap :
    cover property (@(posedge clk) disable iff (!rst_n)
      (oc_cr_held_x[0] == COVER_CAP || oc_cr_held_x[1] == COVER_CAP) && free_count_x != 0);
  end
  // ==========================================================================
  // Proof twins
  // ==========================================================================

  // Same labels as the collector and accept FIFO proofs. The proofs watch
  // one unit and lane, these cover every unit and lane.
  localparam int TWIN_STAMP_W = $clog2(NUM_CU) + 1;

  typedef logic [TWIN_STAMP_W-1:0] twin_stamp_t;

  logic        [NUM_CU-1:0] twin_alloc;
  logic                     twin_alloc_busy;
  logic                     twin_alloc_many;
  logic                     twin_port_clash;
  mask_t       [NUM_CU-1:0] twin_held;
  mask_t       [NUM_CU-1:0] twin_reject;
  mask_t       [NUM_CU-1:0] twin_alloc_mask;
  logic        [NUM_CU-1:0] twin_alloc_ldst;
  warp_t       [NUM_CU-1:0] twin_alloc_warp;
  logic        [NUM_CU-1:0] twin_answered;
  mask_t       [NUM_CU-1:0] twin_taken;
  logic        [NUM_CU-1:0] twin_ldst_q;
  mask_t       [NUM_CU-1:0] twin_owed_q;
  mask_t       [NUM_CU-1:0] twin_done_q;
  logic        [NUM_CU-1:0] twin_replay_q;
  mask_t       [NUM_CU-1:0] twin_expect_q;
  logic        [NUM_CU-1:0] twin_whole_q;
  twin_stamp_t [NUM_CU-1:0] twin_unit_stamp_q;
  twin_stamp_t              twin_alloc_stamp_q[NUM_WARPS];
  twin_stamp_t              twin_free_stamp_q [NUM_WARPS];
  logic                     twin_order_wrong;
  logic                     twin_lane_twice;
  logic                     twin_lane_missed;
  logic                     twin_free_full;
  logic                     twin_replay_wrong;
  logic                     twin_whole_wrong;

  always_comb begin
    twin_alloc      = '0;
    twin_alloc_many = 1'b0;
    for (int p = 0; p < NUM_SCHED; p++) begin
      twin_alloc_many |= (alloc_unit_x[p] & (alloc_unit_x[p] - 1'b1)) != '0;
      twin_alloc_many |= (twin_alloc & alloc_unit_x[p]) != '0;
      twin_alloc |= alloc_unit_x[p];
    end
    twin_alloc_busy = |(twin_alloc & unit_valid_x & ~unit_free_x);
  end

  // The bank port is driven in C2 from the request registered at the end of
  // C1 in the register file. Each granted source keeps its bank and row for
  // the C2 compare, and a bank with an urgent write in C1 is written in C2,
  // so it must see no read then.
  logic [NUM_BANKS-1:0]                             twin_urgent_c2_q;
  logic [   NUM_CU-1:0][NUM_SRC-1:0][NUM_BANKS-1:0] twin_bank_c2_q;
  row_t [   NUM_CU-1:0][NUM_SRC-1:0]                twin_row_c2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_urgent_c2_q <= '0;
    end else begin
      twin_urgent_c2_q <= wb_oc_urgent_c1;
    end
  end

  always_ff @(posedge clk) begin
    twin_bank_c2_q <= yws_collector.unit_bank_x;
    twin_row_c2_q  <= yws_collector.unit_row_x;
  end

  always_comb begin
    twin_port_clash = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      twin_port_clash |= read_grant_c2_q[b] != read_valid_c2_q[b];
      twin_port_clash |= twin_urgent_c2_q[b] && read_valid_c2_q[b];
      for (int u = 0; u < NUM_CU; u++) begin
        for (int k = 0; k < NUM_SRC; k++) begin
          twin_port_clash |= grant_c2_q[u][k] && twin_bank_c2_q[u][k][b] &&
              (!read_valid_c2_q[b] || (twin_row_c2_q[u][k] != read_row_c2_q[b]));
        end
      end
    end
  end

  // Per-unit records at allocation and answer
  always_comb begin
    for (int u = 0; u < NUM_CU; u++) begin
      twin_held[u]       = yws_collector.unit_payload_x[u].mask;
      twin_reject[u]     = '0;
      twin_alloc_mask[u] = '0;
      twin_alloc_ldst[u] = 1'b0;
      twin_alloc_warp[u] = '0;
      for (int p = 0; p < NUM_SCHED; p++) begin
        if (unit_port_x[u][p]) begin
          twin_reject[u] = twin_reject[u] | yws_collector.accept_reject_x[p];
        end
        if (alloc_unit_x[p][u]) begin
          twin_alloc_mask[u] = yws_collector.sch_oc_alloc_i[p].mask;
          twin_alloc_ldst[u] = yws_collector.sch_oc_alloc_i[p].uop.unit == UNIT_LDST;
          twin_alloc_warp[u] = yws_collector.sch_oc_alloc_i[p].warp;
        end
      end
      twin_answered[u] = yws_collector.unit_release_x[u] || yws_collector.unit_replay_x[u];
      twin_taken[u]    = twin_answered[u] ? (twin_held[u] & ~twin_reject[u]) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_ldst_q   <= '0;
      twin_owed_q   <= '0;
      twin_done_q   <= '0;
      twin_replay_q <= '0;
    end else begin
      for (int u = 0; u < NUM_CU; u++) begin
        if (twin_alloc[u]) begin
          twin_ldst_q[u] <= twin_alloc_ldst[u];
          twin_owed_q[u] <= twin_alloc_mask[u];
          twin_done_q[u] <= '0;
        end else begin
          twin_done_q[u] <= twin_done_q[u] | twin_taken[u];
        end
        twin_replay_q[u] <= yws_collector.unit_replay_x[u];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUM_CU; u++) begin
      twin_expect_q[u] <= twin_held[u] & twin_reject[u];
      twin_whole_q[u]  <= twin_reject[u] == twin_held[u];
    end
  end

  // Allocation and free stamps per warp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        twin_alloc_stamp_q[w] <= '0;
        twin_free_stamp_q[w]  <= '0;
      end
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        for (int u = 0; u < NUM_CU; u++) begin
          if (twin_alloc[u] && (int'(twin_alloc_warp[u]) == w)) begin
            twin_alloc_stamp_q[w] <= twin_alloc_stamp_q[w] + 1'b1;
          end
          if (unit_free_x[u] && (int'(unit_warp_x[u]) == w)) begin
            twin_free_stamp_q[w] <= twin_free_stamp_q[w] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUM_CU; u++) begin
      if (twin_alloc[u]) begin
        twin_unit_stamp_q[u] <= twin_alloc_stamp_q[twin_alloc_warp[u]];
      end
    end
  end

  always_comb begin
    twin_order_wrong  = 1'b0;
    twin_lane_twice   = 1'b0;
    twin_lane_missed  = 1'b0;
    twin_free_full    = 1'b0;
    twin_replay_wrong = 1'b0;
    twin_whole_wrong  = 1'b0;
    for (int u = 0; u < NUM_CU; u++) begin
      twin_order_wrong |= yws_collector.unit_move_x[u] &&
          (twin_unit_stamp_q[u] != twin_free_stamp_q[unit_warp_x[u]]);
      if (twin_ldst_q[u] && unit_valid_x[u]) begin
        twin_lane_twice |= (twin_taken[u] & (twin_done_q[u] | ~twin_owed_q[u])) != '0;
      end
      if (twin_ldst_q[u] && unit_free_x[u]) begin
        twin_free_full |= !yws_collector.unit_release_x[u] || (twin_reject[u] != '0);
        twin_lane_missed |= (twin_owed_q[u] & ~(twin_done_q[u] | twin_taken[u])) != '0;
      end
      if (twin_replay_q[u]) begin
        twin_replay_wrong |= !unit_valid_x[u] || (twin_held[u] != twin_expect_q[u]);
        twin_whole_wrong |= twin_whole_q[u] && !unit_valid_x[u];
      end
    end
  end

  a_fv_oc_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_alloc_busy && !twin_alloc_many)
  else $error("collector: unit allocated while held, or twice in a cycle");

  a_fv_oc_bank_port :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_port_clash)
  else $error("collector: second access on a bank port");

  a_fv_oc_warp_order :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_order_wrong)
  else $error("collector: dispatch out of order within a warp");

  // Cycles a pending read waits while its bank is not urgent
  localparam int TWIN_READ_BOUND = (NUM_CU - 1) * NUM_SRC + NUM_SRC - 1;

  logic [NUM_CU-1:0][NUM_SRC-1:0][$clog2(TWIN_READ_BOUND + 2)-1:0] twin_read_wait_q;
  logic                                                            twin_read_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_read_wait_q <= '0;
    end else begin
      for (int u = 0; u < NUM_CU; u++) begin
        for (int k = 0; k < NUM_SRC; k++) begin
          if (twin_alloc[u] || !unit_pending_c1[u][k] || arb_grant_c1[u][k]) begin
            twin_read_wait_q[u][k] <= '0;
          end else if (((yws_collector.unit_bank_x[u][k] & wb_oc_urgent_c1) == '0) &&
                       (int'(twin_read_wait_q[u][k]) <= TWIN_READ_BOUND)) begin
            twin_read_wait_q[u][k] <= twin_read_wait_q[u][k] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    twin_read_late = 1'b0;
    for (int u = 0; u < NUM_CU; u++) begin
      for (int k = 0; k < NUM_SRC; k++) begin
        twin_read_late |= int'(twin_read_wait_q[u][k]) > TWIN_READ_BOUND;
      end
    end
  end

  a_fv_oc_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_read_late)
  else $error("collector: read pending past %0d cycles without an urgent write", TWIN_READ_BOUND);

  a_fv_oc_lane_once :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_lane_twice)
  else $error("collector: LDST lane accepted twice or never requested");

  a_fv_oc_free_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_free_full)
  else $error("collector: LDST unit freed with lanes left");

  a_fv_oc_lane_all :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_lane_missed)
  else $error("collector: LDST unit freed before every lane was accepted");

  a_fv_oc_replay_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_replay_wrong)
  else $error("collector: replay mask differs from the rejected lanes");

  a_fv_oc_whole_reject :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_whole_wrong)
  else $error("collector: whole-mask reject lost the unit");

  // Accept FIFO, per port
  for (genvar p = 0; p < NUM_SCHED; p++) begin : g_twin_accept
    logic [      NUM_CU-1:0]             outstanding_q;
    logic [      NUM_CU-1:0][NUM_CU-1:0] queue_q;
    logic [FIFO_COUNT_W-2:0]             head_q;
    logic [FIFO_COUNT_W-2:0]             tail_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q <= '0;
        tail_q <= '0;
      end else begin
        if (move_pipe_x[p][UNIT_LDST]) begin
          tail_q <= tail_q + 1'b1;
        end
        if (|accept_unit_x[p]) begin
          head_q <= head_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (move_pipe_x[p][UNIT_LDST]) begin
        queue_q[tail_q] <= move_unit_x[p];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= (outstanding_q & ~accept_unit_x[p]) |
                         (move_pipe_x[p][UNIT_LDST] ? move_unit_x[p] : '0);
      end
    end

    a_fv_accept_level :
    assert property (@(posedge clk) disable iff (!rst_n) int'(accept_count_x[p]) <= NUM_CU)
    else $error("collector: accept FIFO %0d above its depth", p);

    a_fv_accept_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(accept_count_x[p]) == $countones(
        outstanding_q
    ))
    else $error("collector: accept FIFO %0d lost or duplicated a request", p);

    a_fv_accept_push_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      !move_pipe_x[p][UNIT_LDST] || (int'(accept_count_x[p]) < NUM_CU) || (|accept_unit_x[p]))
    else $error("collector: push into full accept FIFO %0d", p);

    a_fv_accept_one_unit :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept_unit_x[p]))
    else $error("collector: accept FIFO %0d answered two units", p);

    a_fv_accept_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) (accept_unit_x[p] & ~outstanding_q) == '0)
    else $error("collector: accept FIFO %0d answered a unit with no request", p);

    a_fv_accept_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(|accept_unit_x[p]) || (accept_unit_x[p] == queue_q[head_q]))
    else $error("collector: accept FIFO %0d answered out of order", p);
  end

endmodule

bind yws_collector yws_collector_chk #(
    .NUM_SCHED(NUM_SCHED),
    .NUM_BANKS(NUM_BANKS),
    .NUM_CU   (NUM_CU)
) u_chk (.*);
