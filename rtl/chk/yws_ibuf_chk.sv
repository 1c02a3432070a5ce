// ============================================================================
// yws_ibuf_chk.sv : instruction buffer assertions
// ============================================================================

module yws_ibuf_chk
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED = 1,
    localparam int LW        = NUM_WARPS / NUM_SCHED
) (
    input logic                           clk,
    // Assertions are disabled by the same asynchronous reset as the unit
    /* verilator lint_off SYNCASYNCNET */
    input logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                           ws_fe_req_valid_f,
    input logic                           fe_ws_req_ready_f,
    input fetch_req_t                     ws_fe_req_f,
    input logic                           fe_ws_rsp_valid_r,
    input logic                           ws_fe_rsp_ready_r,
    input fetch_rsp_t                     fe_ws_rsp_r,
    input logic                           rsp_valid_q,
    input fetch_rsp_t                     rsp_q,
    input logic                           ib_sb_fill_valid_r,
    input warp_t                          ib_sb_fill_warp_r,
    input logic                           ib_sb_fill_slot_r,
    input logic       [LW-1:0]            ib_sch_head_valid_i,
    input logic                           sch_ib_pop_valid_i,
    input warp_t                          sch_ib_pop_warp_i,
    input logic       [LW-1:0][SLOTS-1:0] slot_valid_q,
    input logic       [LW-1:0][      1:0] inflight_q,
    input logic       [LW-1:0]            epoch_q,
    input logic       [LW-1:0]            restart_hit_x,
    input logic       [LW-1:0]            reserve_hit_f,
    input logic       [LW-1:0]            rsp_hit_r
);

  // ==========================================================================
  // Derived terms
  // ==========================================================================

  localparam int TAG_WARP_W = WARP_W;
  localparam int INDEX_W = $clog2(LW);

  typedef logic [INDEX_W-1:0] index_t;

  logic [FETCH_TAG_W-1:0] rsp_tag_r;
  warp_t port_warp_r0;
  warp_t rsp_warp_r;
  index_t rsp_index_r;
  index_t fill_index_r;
  index_t pop_index_i;
  logic restart_stale_x;
  logic [LW-1:0][1:0] stale_q;
  logic rsp_epoch_r;
  logic rsp_slot_r;
  logic rsp_fresh_r;
  logic inflight_over_x;

  assign rsp_tag_r = rsp_q.tag;
  assign port_warp_r0 = fe_ws_rsp_r.tag[TAG_WARP_W-1:0];
  assign rsp_warp_r = rsp_tag_r[TAG_WARP_W-1:0];
  assign rsp_slot_r = rsp_tag_r[TAG_WARP_W];
  assign rsp_epoch_r = rsp_tag_r[TAG_WARP_W+1];
  assign rsp_index_r = index_t'(rsp_warp_r);
  assign fill_index_r = index_t'(ib_sb_fill_warp_r);
  assign pop_index_i = index_t'(sch_ib_pop_warp_i);
  assign rsp_fresh_r  = rsp_valid_q && (int'(rsp_warp_r) < LW) &&
                        (rsp_epoch_r == epoch_q[rsp_index_r]) && !restart_hit_x[rsp_index_r];

  // Stale responses in flight per warp, the registered one included. The
  // one-bit epoch can tell only one generation apart, so a second redirect
  // must wait until they are back. A pick in the restart cycle is stale too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int w = 0; w < LW; w++) begin
        if (restart_hit_x[w]) begin
          stale_q[w] <= inflight_q[w] + 2'(reserve_hit_f[w]) - 2'(rsp_hit_r[w]);
        end else if (rsp_hit_r[w] && (rsp_epoch_r != epoch_q[w])) begin
          stale_q[w] <= stale_q[w] - 2'd1;
        end
      end
    end
  end

  always_comb begin
    restart_stale_x = 1'b0;
    for (int w = 0; w < LW; w++) begin
      restart_stale_x |= restart_hit_x[w] && (stale_q[w] != 2'd0);
    end
  end

  always_comb begin
    inflight_over_x = 1'b0;
    for (int w = 0; w < LW; w++) begin
      inflight_over_x |= inflight_q[w] > 2'd2;
    end
  end

  // ==========================================================================
  // Fetch handshake
  // ==========================================================================

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ws_fe_req_valid_f && !fe_ws_req_ready_f |=> ws_fe_req_valid_f && $stable(
      ws_fe_req_f
  ))
  else $error("fetch request dropped or changed before ready");

  a_req_warp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ws_fe_req_valid_f |-> int'(ws_fe_req_f.warp) < NUM_WARPS)
  else $error("fetch request names warp %0d", ws_fe_req_f.warp);

  a_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ws_fe_rsp_ready_r)
  else $error("fetch response ready low out of reset");

  a_rsp_warp_range :
  assert property (@(posedge clk) disable iff (!rst_n) fe_ws_rsp_valid_r |-> int'(port_warp_r0) < LW)
  else $error("fetch response tag names local warp %0d", port_warp_r0);

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_ws_rsp_valid_r && (int'(port_warp_r0) < LW) |->
      inflight_q[index_t'(port_warp_r0)] != 2'd0)
  else $error("fetch response for warp %0d with nothing in flight", port_warp_r0);

  // Response register
  a_rsp_reg_load :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_q == $past(
      fe_ws_rsp_valid_r && ws_fe_rsp_ready_r
  ))
  else $error("fetch response register valid does not follow the handshake");

  a_rsp_reg_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_ws_rsp_valid_r && ws_fe_rsp_ready_r |=> rsp_q == $past(
      fe_ws_rsp_r
  ))
  else $error("fetch response register does not hold the accepted response");

  a_rsp_reg_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid_q && (int'(rsp_warp_r) < LW) |-> inflight_q[rsp_index_r] != 2'd0)
  else $error("registered fetch response for warp %0d with nothing in flight", rsp_warp_r);

  a_rsp_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    ib_sb_fill_valid_r == rsp_fresh_r &&
      (!rsp_fresh_r || (ib_sb_fill_warp_r == rsp_warp_r && ib_sb_fill_slot_r == rsp_slot_r)))
  else $error("fill does not match the current-epoch response");

  a_rsp_stale_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid_q && (int'(rsp_warp_r) < LW) && (rsp_epoch_r != epoch_q[rsp_index_r]) |->
      stale_q[rsp_index_r] != 2'd0)
  else $error("stale response for warp %0d with no stale fetch in flight", rsp_warp_r);

  a_restart_no_stale :
  assert property (@(posedge clk) disable iff (!rst_n) !restart_stale_x)
  else $error("redirect while stale fetches are still in flight");

  // ==========================================================================
  // Slots
  // ==========================================================================

  a_inflight_max :
  assert property (@(posedge clk) disable iff (!rst_n) !inflight_over_x)
  else $error("fetch in-flight count above two");

  a_fill_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ib_sb_fill_valid_r |-> !slot_valid_q[fill_index_r][ib_sb_fill_slot_r])
  else $error("fill into valid slot %0d of warp %0d", ib_sb_fill_slot_r, ib_sb_fill_warp_r);

  a_pop_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_ib_pop_valid_i |-> ib_sch_head_valid_i[pop_index_i])
  else $error("pop of empty head, warp %0d", sch_ib_pop_warp_i);

endmodule

bind yws_ibuf yws_ibuf_chk #(.NUM_SCHED(NUM_SCHED)) u_chk (.*);
