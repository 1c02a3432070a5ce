// ============================================================================
// yws_warp_ctrl_chk.sv : warp table, barrier and retire assertions
// ============================================================================

module yws_warp_ctrl_chk
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1
) (
    input logic clk,
    // Reset is read by disable iff as well as by the async flops of the unit
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Unit ports
    input logic    cta_ws_launch_valid_x,
    input logic    ws_cta_launch_ready_x,
    input launch_t cta_ws_launch_x,
    input logic    ws_cta_retire_valid_x,
    input logic    cta_ws_retire_ready_x,
    input retire_t ws_cta_retire_x,

    // Internal state
    input logic                    launch_fire_x,
    input logic                    launch_valid_q,
    input launch_t                 launch_q,
    input logic    [NUM_SCHED-1:0] sch_wc_bar_valid_i,
    input logic    [NUM_SCHED-1:0] arrival_valid_q,
    input warp_t   [NUM_SCHED-1:0] arrival_warp_q,
    input logic    [NUM_WARPS-1:0] warp_free_x,
    input logic    [NUM_WARPS-1:0] warp_active_x,
    input logic    [NUM_WARPS-1:0] warp_barrier_x,
    input logic    [NUM_WARPS-1:0] warp_drain_x,
    input logic    [NUM_WARPS-1:0] warp_report_x,
    input logic    [NUM_WARPS-1:0] bar_hit_x,
    input logic    [NUM_WARPS-1:0] end_hit_x,
    input warp_t                   cta_warps_q       [CTA_SLOTS],
    input warp_t                   cta_arrivals_q    [CTA_SLOTS],
    input warp_t                   cta_finished_q    [CTA_SLOTS],
    input warp_t                   cta_retired_q     [CTA_SLOTS]
);

  // ==========================================================================
  // Launch and retire handshakes
  // ==========================================================================

  logic [NUM_WARPS-1:0] named_onehot_x;
  logic [NUM_WARPS-1:0] retire_onehot_x;

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      named_onehot_x[w]  = int'(cta_ws_launch_x.warp) == w;
      retire_onehot_x[w] = int'(ws_cta_retire_x.warp) == w;
    end
  end

  a_launch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cta_ws_launch_valid_x && !ws_cta_launch_ready_x |=>
      cta_ws_launch_valid_x && $stable(
      cta_ws_launch_x
  ))
  else $error("warp_ctrl: launch request dropped or changed before ready");

  a_launch_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cta_ws_launch_valid_x |-> int'(cta_ws_launch_x.warp) < NUM_WARPS)
  else $error("warp_ctrl: launch names a warp out of range");

  // An empty launch mask would leave a pending entry with no lanes to write
  a_launch_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_fire_x |-> cta_ws_launch_x.mask != '0 && cta_ws_launch_x.reg_count != '0)
  else $error("warp_ctrl: launch with an empty mask or no registers");

  a_launch_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_fire_x |-> (named_onehot_x & ~warp_free_x) == '0)
  else $error("warp_ctrl: launch into a warp that is not FREE");

  a_launch_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_fire_x |-> !(launch_valid_q && launch_q.warp == cta_ws_launch_x.warp))
  else $error("warp_ctrl: launch taken for a warp whose registered launch is pending");

  a_launch_apply_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_valid_q |-> warp_free_x[launch_q.warp])
  else $error("warp_ctrl: registered launch applied to a warp that is not FREE");

  a_launch_applied :
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid_q |=> warp_active_x[$past(
      launch_q.warp
  )])
  else $error("warp_ctrl: registered launch did not make its warp ACTIVE");

  a_retire_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ws_cta_retire_valid_x && !cta_ws_retire_ready_x |=>
      ws_cta_retire_valid_x && $stable(
      ws_cta_retire_x
  ))
  else $error("warp_ctrl: retire offer dropped or changed before ready");

  a_retire_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    ws_cta_retire_valid_x |-> (retire_onehot_x & warp_report_x) != '0)
  else $error("warp_ctrl: retire offered for a warp not in REPORT");

  // ==========================================================================
  // Events
  // ==========================================================================

  a_end_active :
  assert property (@(posedge clk) disable iff (!rst_n) (end_hit_x & ~warp_active_x) == '0)
  else $error("warp_ctrl: finish or fault for a warp that is not ACTIVE");

  a_bar_active :
  assert property (@(posedge clk) disable iff (!rst_n) (bar_hit_x & ~warp_active_x) == '0)
  else $error("warp_ctrl: barrier arrival from a warp that is not ACTIVE");

  a_bar_end_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (bar_hit_x & end_hit_x) == '0)
  else $error("warp_ctrl: barrier arrival and warp end in one cycle");

  // ==========================================================================
  // Barrier arrivals
  // ==========================================================================

  // The scheduler lets go of a warp that issued BAR once the warp is not
  // ACTIVE, so every arrival must leave its warp out of ACTIVE for at least
  // one cycle, including the arrival that completes the barrier. The warp
  // leaves ACTIVE the cycle after its BAR and is still waiting in the cycle
  // its count first reaches the release check.
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_arrival
    a_arrival_leaves_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      arrival_valid_q[s] |-> warp_barrier_x[arrival_warp_q[s]])
    else $error("warp_ctrl: counted arrival of a warp that is not in BARRIER");

    a_arrival_waits_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      arrival_valid_q[s] |=> warp_barrier_x[$past(
        arrival_warp_q[s]
    )])
    else $error("warp_ctrl: warp released in the cycle its arrival was counted");

    a_arrival_from_bar :
    assert property (@(posedge clk) disable iff (!rst_n) arrival_valid_q[s] |-> $past(
        sch_wc_bar_valid_i[s]
    ))
    else $error("warp_ctrl: arrival counted without a BAR");
  end

  // ==========================================================================
  // Warp states
  // ==========================================================================

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    a_state_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(
        {warp_free_x[w], warp_active_x[w], warp_barrier_x[w], warp_drain_x[w], warp_report_x[w]}
    ))
    else $error("warp_ctrl: warp %0d has no legal state", w);

    a_bar_leaves_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      bar_hit_x[w] && warp_active_x[w] |=> warp_barrier_x[w])
    else $error("warp_ctrl: warp %0d still ACTIVE the cycle after its BAR", w);

    a_enter_active :
    assert property (@(posedge clk) disable iff (!rst_n) warp_active_x[w] && !$past(
        warp_active_x[w]
    ) |-> $past(
        warp_free_x[w] || warp_barrier_x[w]
    ))
    else $error("warp_ctrl: warp %0d entered ACTIVE on an illegal edge", w);

    a_enter_barrier :
    assert property (@(posedge clk) disable iff (!rst_n) warp_barrier_x[w] && !$past(
        warp_barrier_x[w]
    ) |-> $past(
        warp_active_x[w]
    ))
    else $error("warp_ctrl: warp %0d entered BARRIER on an illegal edge", w);

    a_enter_drain :
    assert property (@(posedge clk) disable iff (!rst_n) warp_drain_x[w] && !$past(
        warp_drain_x[w]
    ) |-> $past(
        warp_active_x[w]
    ))
    else $error("warp_ctrl: warp %0d entered DRAIN on an illegal edge", w);

    a_enter_report :
    assert property (@(posedge clk) disable iff (!rst_n) warp_report_x[w] && !$past(
        warp_report_x[w]
    ) |-> $past(
        warp_drain_x[w]
    ))
    else $error("warp_ctrl: warp %0d entered REPORT on an illegal edge", w);

    a_enter_free :
    assert property (@(posedge clk) disable iff (!rst_n) warp_free_x[w] && !$past(
        warp_free_x[w]
    ) |-> $past(
        warp_report_x[w]
    ))
    else $error("warp_ctrl: warp %0d entered FREE on an illegal edge", w);
  end

  // ==========================================================================
  // CTA counts
  // ==========================================================================

  for (genvar c = 0; c < CTA_SLOTS; c++) begin : g_cta
    a_arrivals_bound :
    assert property (@(posedge clk) disable iff (!rst_n) cta_arrivals_q[c] <= cta_warps_q[c])
    else $error("warp_ctrl: CTA slot %0d arrivals exceed its warp count", c);

    a_barrier_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (WARP_W + 1)'(cta_arrivals_q[c]) + (WARP_W + 1)'(cta_finished_q[c]) <=
        (WARP_W + 1)'(cta_warps_q[c]))
    else $error("warp_ctrl: CTA slot %0d arrivals plus finished exceed its warp count", c);

    a_retired_bound :
    assert property (@(posedge clk) disable iff (!rst_n) cta_retired_q[c] <= cta_finished_q[c])
    else $error("warp_ctrl: CTA slot %0d retired more warps than finished", c);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic cover_retire_fire;
  logic cover_barrier_exited;

  assign cover_retire_fire = ws_cta_retire_valid_x && cta_ws_retire_ready_x;

  // Release condition of the unit, taken with finished warps in the count
  always_comb begin
    cover_barrier_exited = 1'b0;
    for (int c = 0; c < CTA_SLOTS; c++) begin
      cover_barrier_exited = cover_barrier_exited ||
          (cta_arrivals_q[c] != '0 && cta_finished_q[c] != '0 &&
           (WARP_W + 1)'(cta_arrivals_q[c]) + (WARP_W + 1)'(cta_finished_q[c]) ==
           (WARP_W + 1)'(cta_warps_q[c]));
    end
  end

  c_barrier_with_exited :
  cover property (@(posedge clk) disable iff (!rst_n) cover_barrier_exited);

  c_fault_reg_range :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_retire_fire && ws_cta_retire_x.status == STATUS_REG_RANGE);

  c_fault_bad_opcode :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_retire_fire && ws_cta_retire_x.status == STATUS_BAD_OPCODE);

  c_fault_stack_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_retire_fire && ws_cta_retire_x.status == STATUS_STACK_OVERFLOW);
  // ==========================================================================
  // Proof twins
  // ==========================================================================

  // Same labels as the barrier proof. Warps launched into each open CTA are
  // counted from the registered launch, in the cycle the unit applies it,
  // and from the retire port.
  logic  [CTA_SLOTS-1:0] twin_open_q;
  warp_t                 twin_launched_q[CTA_SLOTS];
  logic  [CTA_SLOTS-1:0] twin_last_retire;
  logic                  twin_early;
  logic                  twin_short;

  always_comb begin
    for (int c = 0; c < CTA_SLOTS; c++) begin
      twin_last_retire[c] = ws_cta_retire_valid_x && cta_ws_retire_ready_x &&
                            (int'(ws_cta_retire_x.cta) == c) &&
                            ((cta_retired_q[c] + 1'b1) == cta_warps_q[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_open_q <= '0;
      for (int c = 0; c < CTA_SLOTS; c++) begin
        twin_launched_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CTA_SLOTS; c++) begin
        if (launch_valid_q && (int'(launch_q.cta) == c) &&
            (!twin_open_q[c] || twin_last_retire[c])) begin
          twin_open_q[c]     <= 1'b1;
          twin_launched_q[c] <= warp_t'(1);
        end else if (launch_valid_q && (int'(launch_q.cta) == c)) begin
          twin_launched_q[c] <= twin_launched_q[c] + 1'b1;
        end else if (twin_last_retire[c]) begin
          twin_open_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    twin_early = 1'b0;
    twin_short = 1'b0;
    for (int c = 0; c < CTA_SLOTS; c++) begin
      if (yws_warp_ctrl.cta_release_x[c]) begin
        twin_short |= !twin_open_q[c] || (twin_launched_q[c] != cta_warps_q[c]);
        for (int w = 0; w < NUM_WARPS; w++) begin
          twin_early |= (int'(yws_warp_ctrl.cta_q[w]) == c) && (warp_active_x[w] || warp_drain_x[w]);
        end
      end
    end
  end

  // The barrier proof assumes this of its inputs. The unit reads its warp
  // table at the arrival's warp before it checks the warp is ACTIVE.
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_twin_arrival
    a_bar_warp_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_wc_bar_valid_i[s] |-> (int'(yws_warp_ctrl.sch_wc_bar_warp_i[s]) < NUM_WARPS))
    else $error("warp_ctrl: barrier arrival %0d names a warp out of range", s);
  end

  a_fv_wc_barrier_all_arrived :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_early)
  else $error("warp_ctrl: barrier released with a warp still running or draining");

  a_fv_wc_barrier_all_launched :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_short)
  else $error("warp_ctrl: barrier released before every warp of the CTA launched");

endmodule

bind yws_warp_ctrl yws_warp_ctrl_chk #(.NUM_SCHED(NUM_SCHED)) u_chk (.*);
