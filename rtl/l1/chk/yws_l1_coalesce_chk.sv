// ============================================================================
// yws_l1_coalesce_chk.sv : coalescer handshake, pass and reservation checks
// ============================================================================

module yws_l1_coalesce_chk
  import yws_l1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Unit ports, some read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          req_co_valid_a,
    input logic          co_req_ready_a,
    input l1_areq_t      req_co_areq_a,
    input logic          prt_co_replay_valid_c,
    input logic          co_prt_replay_ready_c,
    input l1_replay_t    prt_co_replay_c,
    input logic          mem_co_fill_valid_c,
    input logic          co_mem_fill_take_c,
    input l1_fill_t      mem_co_fill_c,
    input logic          mem_co_slot_ok_c,
    input logic          co_mem_slot_take_c,
    input logic          mem_co_writes_idle_c,
    input logic          resp_co_record_ok_c,
    input logic          co_resp_record_take_c,
    input logic          resp_co_accept_ok_c,
    input logic          co_resp_accept_take_c,
    input logic          co_tag_valid_c,
    input l1_access_t    co_tag_access_c,
    input logic          co_tag_fill_valid_c,
    input l1_fill_t      co_tag_fill_c,
    input l1_co_events_t co_csr_events_c,
    /* verilator lint_on UNUSEDSIGNAL */

    // Internal state
    input logic         first_q,
    input lane_mask_t   remaining_q,
    input lane_mask_t   remaining,
    input access_kind_e head_kind,
    input lane_mask_t   head_lanes,
    input logic         head_last,
    input logic         head_go,
    input logic         replay_go,
    input logic         fill_go,
    input logic         fill_urgent
);

  localparam int COUNT_W = LANE_W + 2;

  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // History
  // ==========================================================================

  // Previous cycle in flops, so that every check reads plain signals
  logic       a_stall_q;
  logic       replay_stall_q;
  logic       fill_wait_q;
  logic       first_prev_q;
  l1_areq_t   areq_q;
  l1_replay_t replay_q;
  l1_fill_t   fill_q;
  lane_mask_t remaining_prev_q;
  logic       store_t2_q;
  logic       store_t1;
  logic       access_go;

  assign access_go = replay_go || head_go;
  assign store_t1  = co_tag_valid_c && (co_tag_access_c.kind == ACCESS_GLOBAL) &&
      (co_tag_access_c.op == OP_ST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_stall_q        <= 1'b0;
      replay_stall_q   <= 1'b0;
      fill_wait_q      <= 1'b0;
      first_prev_q     <= 1'b1;
      remaining_prev_q <= '0;
      store_t2_q       <= 1'b0;
    end else begin
      a_stall_q        <= req_co_valid_a && !co_req_ready_a;
      replay_stall_q   <= prt_co_replay_valid_c && !co_prt_replay_ready_c;
      fill_wait_q      <= mem_co_fill_valid_c && !co_mem_fill_take_c;
      first_prev_q     <= first_q;
      remaining_prev_q <= remaining_q;
      store_t2_q       <= store_t1;
    end
  end

  always_ff @(posedge clk) begin
    areq_q   <= req_co_areq_a;
    replay_q <= prt_co_replay_c;
    fill_q   <= mem_co_fill_c;
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_head_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) co_req_ready_a |-> req_co_valid_a)
  else $error("coalescer ready without a head request");

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_stall_q |-> req_co_valid_a && (req_co_areq_a == areq_q))
  else $error("head request dropped or changed before ready");

  a_replay_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    co_prt_replay_ready_c |-> prt_co_replay_valid_c)
  else $error("replay ready without a replay");

  a_replay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_stall_q |-> prt_co_replay_valid_c && (prt_co_replay_c == replay_q))
  else $error("replay dropped or changed before ready");

  a_fill_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) co_mem_fill_take_c |-> mem_co_fill_valid_c)
  else $error("fill taken from an empty buffer");

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_wait_q |-> mem_co_fill_valid_c && (mem_co_fill_c == fill_q))
  else $error("buffered fill dropped or changed before it was taken");

  // ==========================================================================
  // One access per cycle and reservations
  // ==========================================================================

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(replay_go && head_go))
  else $error("replay and head access in one cycle");

  a_slot_ok :
  assert property (@(posedge clk) disable iff (!rst_n) co_mem_slot_take_c |-> mem_co_slot_ok_c)
  else $error("memory slot taken while none is free");

  a_record_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    co_resp_record_take_c |-> resp_co_record_ok_c)
  else $error("record taken while none is free");

  a_accept_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    co_resp_accept_take_c |-> resp_co_accept_ok_c)
  else $error("accept slot taken while none is free");

  a_takes_with_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    (co_mem_slot_take_c || co_resp_record_take_c || co_resp_accept_take_c) |-> access_go)
  else $error("reservation taken without an access");

  a_accept_on_first :
  assert property (@(posedge clk) disable iff (!rst_n) co_resp_accept_take_c == (head_go && first_q))
  else $error("accept slot not taken exactly by a first access");

  a_valid_follows_go :
  assert property (@(posedge clk) disable iff (!rst_n) access_go |=> co_tag_valid_c)
  else $error("access left C without reaching T1");

  // ==========================================================================
  // Remaining lanes
  // ==========================================================================

  a_lanes_remaining :
  assert property (@(posedge clk) disable iff (!rst_n) (head_lanes & ~remaining) == '0)
  else $error("access takes a lane that is not remaining");

  a_lanes_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_go && ((head_kind == ACCESS_GLOBAL) || (head_kind == ACCESS_SHARED)) |->
    (head_lanes != '0))
  else $error("lane access with no lane");

  a_remaining_shrinks :
  assert property (@(posedge clk) disable iff (!rst_n)
    !first_q && !first_prev_q |-> (remaining_q & ~remaining_prev_q) == '0)
  else $error("remaining mask grew");

  a_remaining_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) !first_q |-> (remaining_q != '0))
  else $error("request held with no lane left");

  // ==========================================================================
  // Every lane exactly once, N passes for an N-way conflict
  // ==========================================================================

  lane_mask_t sent_q;
  count_t     passes_q;
  lane_mask_t expected_lanes;
  lane_mask_t word_leader;
  count_t     expected_passes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q   <= '0;
      passes_q <= '0;
    end else if (head_go) begin
      sent_q   <= head_last ? '0 : (sent_q | head_lanes);
      passes_q <= head_last ? '0 : passes_q + 1'b1;
    end
  end

  assign expected_lanes = ((req_co_areq_a.op == OP_LD) || (req_co_areq_a.op == OP_ST) ||
                           (req_co_areq_a.op == OP_LD_BYPASS) ||
                           (req_co_areq_a.op == OP_LD_SHARED) ||
                           (req_co_areq_a.op == OP_ST_SHARED)) ? req_co_areq_a.mask : '0;

  // A word's leader is its lowest lane. The passes a shared request needs are
  // the most leaders in one bank.
  always_comb begin
    expected_passes = '0;
    for (int j = 0; j < NUM_LANES; j++) begin
      word_leader[j] = req_co_areq_a.mask[j];
      for (int k = 0; k < j; k++) begin
        if (req_co_areq_a.same_word[j][k]) word_leader[j] = 1'b0;
      end
    end
    for (int i = 0; i < NUM_LANES; i++) begin
      if (count_t'($countones(req_co_areq_a.same_bank[i] & word_leader)) > expected_passes) begin
        expected_passes = count_t'($countones(req_co_areq_a.same_bank[i] & word_leader));
      end
    end
  end

  a_lane_once :
  assert property (@(posedge clk) disable iff (!rst_n) head_go |-> (sent_q & head_lanes) == '0)
  else $error("lane left C twice");

  a_every_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_go && head_last |-> (sent_q | head_lanes) == expected_lanes)
  else $error("request left C with lanes %h of %h", sent_q | head_lanes, expected_lanes);

  a_shared_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_go && head_last && (head_kind == ACCESS_SHARED) |-> (passes_q + 1'b1) == expected_passes)
  else $error("shared request took %0d passes, needs %0d", passes_q + 1'b1, expected_passes);

  // ==========================================================================
  // FENCE
  // ==========================================================================

  // Stores are seen at the coalescer's own output, T1, and followed to T2
  a_fence_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_go && (head_kind == ACCESS_FENCE) |->
    mem_co_writes_idle_c && !store_t1 && !store_t2_q)
  else $error("FENCE left C while writes were pending");

  // ==========================================================================
  // Fills
  // ==========================================================================

  logic [$clog2(FILL_WAIT_LIMIT+2)-1:0] fill_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_age_q <= '0;
    end else if (!mem_co_fill_valid_c || co_mem_fill_take_c) begin
      fill_age_q <= '0;
    end else begin
      fill_age_q <= fill_age_q + 1'b1;
    end
  end

  a_fill_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_age_q) <= FILL_WAIT_LIMIT)
  else $error("fill waited past its limit");

  a_fill_urgent_alone :
  assert property (@(posedge clk) disable iff (!rst_n) fill_urgent |-> fill_go && !access_go)
  else $error("fill at its wait limit did not go alone");

  a_fill_banks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    co_tag_valid_c && co_tag_fill_valid_c |->
    (lane_banks(
      co_tag_access_c.mask, co_tag_access_c.bank
  ) & sector_banks(
      co_tag_fill_c.sectors
  )) == '0)
  else $error("fill and access share a bank");

  a_fill_alone_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_co_fill_valid_c && !access_go |-> co_mem_fill_take_c)
  else $error("fill held in a cycle with no access");

  // ==========================================================================
  // Store data and words
  // ==========================================================================

  // The head record of the previous cycle is the one that formed the access
  // now in T1. A later lane overwrites an earlier one on the same word.
  logic       store_t1_data;
  line_data_t routed_data;
  bank_mask_t routed_words;

  assign store_t1_data = co_tag_valid_c && (co_tag_access_c.kind != ACCESS_REPLAY) &&
      ((co_tag_access_c.op == OP_ST) || (co_tag_access_c.op == OP_ST_SHARED));

  always_comb begin
    routed_data  = '0;
    routed_words = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (co_tag_access_c.mask[lane]) begin
        routed_data[co_tag_access_c.bank[lane]]  = areq_q.data[lane];
        routed_words[co_tag_access_c.bank[lane]] = 1'b1;
      end
    end
  end

  a_words_of_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    co_tag_valid_c |-> co_tag_access_c.words == routed_words)
  else $error("access words differ from the banks of its lanes");

  a_store_highest_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_t1_data |-> co_tag_access_c.data == routed_data)
  else $error("store data not from the highest lane of each word");

  // ==========================================================================
  // Events
  // ==========================================================================

  a_event_access :
  assert property (@(posedge clk) disable iff (!rst_n) co_csr_events_c.access == co_tag_valid_c)
  else $error("access event differs from the access valid");

  a_event_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    co_csr_events_c.replay == (co_tag_valid_c && (co_tag_access_c.kind == ACCESS_REPLAY)))
  else $error("replay event differs from the replay access");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_fill_paired :
  cover property (@(posedge clk) disable iff (!rst_n) fill_go && access_go);

  c_fill_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) fill_urgent);

  c_fence_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_co_valid_a && (head_kind == ACCESS_FENCE) && !head_go);

  c_head_passes_replay :
  cover property (@(posedge clk) disable iff (!rst_n) prt_co_replay_valid_c && head_go);

  c_shared_full_conflict :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_go && head_last && (head_kind == ACCESS_SHARED) && (int'(passes_q) == NUM_LANES - 1));

  c_global_uncoalesced :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_go && head_last && (head_kind == ACCESS_GLOBAL) && (int'(passes_q) == NUM_LANES - 1));

  c_fence_waits_writes :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_co_valid_a && (head_kind == ACCESS_FENCE) && !head_go &&
    (!mem_co_writes_idle_c || store_t1 || store_t2_q));

  c_global_waits_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_co_valid_a && (head_kind == ACCESS_GLOBAL) && !head_go && !mem_co_slot_ok_c);

  c_replay_waits_record :
  cover property (@(posedge clk) disable iff (!rst_n)
    prt_co_replay_valid_c && !co_prt_replay_ready_c && !resp_co_record_ok_c);

  c_fill_with_fence :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_go && head_go && (head_kind == ACCESS_FENCE));

  // Shared conflict degree, one point per pass count
  localparam int MAX_PASSES = 32;

  logic [MAX_PASSES:1] shared_done_x;

  for (genvar n = 1; n <= MAX_PASSES; n++) begin : g_shared_done
    assign shared_done_x[n] = head_go && head_last && (head_kind == ACCESS_SHARED) &&
        (int'(passes_q) == n - 1);
  end

  c_shared_conflict_1 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[1]);

  c_shared_conflict_2 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[2]);

  c_shared_conflict_3 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[3]);

  c_shared_conflict_4 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[4]);

  c_shared_conflict_5 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[5]);

  c_shared_conflict_6 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[6]);

  c_shared_conflict_7 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[7]);

  c_shared_conflict_8 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[8]);

  c_shared_conflict_9 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[9]);

  c_shared_conflict_10 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[10]);

  c_shared_conflict_11 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[11]);

  c_shared_conflict_12 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[12]);

  c_shared_conflict_13 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[13]);

  c_shared_conflict_14 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[14]);

  c_shared_conflict_15 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[15]);

  c_shared_conflict_16 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[16]);

  c_shared_conflict_17 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[17]);

  c_shared_conflict_18 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[18]);

  c_shared_conflict_19 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[19]);

  c_shared_conflict_20 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[20]);

  c_shared_conflict_21 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[21]);

  c_shared_conflict_22 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[22]);

  c_shared_conflict_23 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[23]);

  c_shared_conflict_24 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[24]);

  c_shared_conflict_25 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[25]);

  c_shared_conflict_26 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[26]);

  c_shared_conflict_27 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[27]);

  c_shared_conflict_28 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[28]);

  c_shared_conflict_29 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[29]);

  c_shared_conflict_30 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[30]);

  c_shared_conflict_31 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[31]);

  c_shared_conflict_32 :
  cover property (@(posedge clk) disable iff (!rst_n) shared_done_x[32]);

endmodule

bind yws_l1_coalesce yws_l1_coalesce_chk u_chk (.*);
