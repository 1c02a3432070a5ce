// ============================================================================
// tb_scoreboard.sv : scoreboard unit testbench
// ============================================================================

module tb_scoreboard;

  import yws_pkg::*;

  localparam int NUM_SCHED = 1;
  localparam int NUM_BANKS = 4;
  localparam int LW = NUM_WARPS / NUM_SCHED;
  localparam int HOT_WARPS = 4;
  localparam int REG_SPAN = 8;
  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG = 200000;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                                         clk;
  logic                                         rst_n;
  logic                                         ib_sb_fill_valid_r;
  warp_t                                        ib_sb_fill_warp_r;
  logic                                         ib_sb_fill_slot_r;
  uop_t                                         ib_sb_fill_uop_r;
  logic                                         sch_sb_issue_valid_i;
  warp_t                                        sch_sb_issue_warp_i;
  logic                                         sch_sb_issue_slot_i;
  logic                                         sch_sb_issue_alloc_i;
  reg_t                                         sch_sb_issue_dst_i;
  tag_t                                         sch_sb_issue_tag_i;
  lane_count_t                                  sch_sb_issue_count_i;
  logic        [       LW-1:0][      SLOTS-1:0] sb_sch_dep_clear_i;
  logic        [       LW-1:0][      SLOTS-1:0] sb_sch_cross_i;
  logic        [       LW-1:0]                  sb_sch_free_valid_i;
  logic        [       LW-1:0]                  sb_sch_free_two_i;
  tag_t        [       LW-1:0]                  sb_sch_free_tag_i;
  logic        [NUM_BANKS-1:0]                  wb_sb_release_valid_w;
  release_t    [NUM_BANKS-1:0]                  wb_sb_release_w;
  logic        [       LW-1:0]                  sb_wc_pending_x;
  logic        [       LW-1:0][PWT_ENTRIES-1:0] sb_wb_entry_valid_x;

  yws_scoreboard #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ib_sb_fill_valid_r   (ib_sb_fill_valid_r),
      .ib_sb_fill_warp_r    (ib_sb_fill_warp_r),
      .ib_sb_fill_slot_r    (ib_sb_fill_slot_r),
      .ib_sb_fill_uop_r     (ib_sb_fill_uop_r),
      .sch_sb_issue_valid_i (sch_sb_issue_valid_i),
      .sch_sb_issue_warp_i  (sch_sb_issue_warp_i),
      .sch_sb_issue_slot_i  (sch_sb_issue_slot_i),
      .sch_sb_issue_alloc_i (sch_sb_issue_alloc_i),
      .sch_sb_issue_dst_i   (sch_sb_issue_dst_i),
      .sch_sb_issue_tag_i   (sch_sb_issue_tag_i),
      .sch_sb_issue_count_i (sch_sb_issue_count_i),
      .sb_sch_dep_clear_i   (sb_sch_dep_clear_i),
      .sb_sch_cross_i       (sb_sch_cross_i),
      .sb_sch_free_valid_i  (sb_sch_free_valid_i),
      .sb_sch_free_two_i    (sb_sch_free_two_i),
      .sb_sch_free_tag_i    (sb_sch_free_tag_i),
      .wb_sb_release_valid_w(wb_sb_release_valid_w),
      .wb_sb_release_w      (wb_sb_release_w),
      .sb_wc_pending_x      (sb_wc_pending_x),
      .sb_wb_entry_valid_x  (sb_wb_entry_valid_x)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef struct {
    bit dst_valid;
    int dst;
    bit src_valid[NUM_SRC];
    int src[NUM_SRC];
  } fields_t;

  bit      m_valid          [LW][PWT_ENTRIES];
  int      m_reg            [LW][PWT_ENTRIES];
  int      m_lanes          [LW][PWT_ENTRIES];
  bit      m_dep            [LW][      SLOTS] [PWT_ENTRIES];
  fields_t m_fields         [LW][      SLOTS];

  // Slots the testbench has filled and not yet issued
  bit      t_slot           [LW][      SLOTS];

  // Corner-case counters for random traffic
  int      n_fill_issue;
  int      n_fill_freed;
  int      n_double_release;
  int      n_hand_over;
  int      n_waw;

  function automatic bit uses(input fields_t f, input int register);
    bit hit;
    hit = f.dst_valid && (f.dst == register);
    for (int k = 0; k < NUM_SRC; k++) begin
      hit |= f.src_valid[k] && (f.src[k] == register);
    end
    return hit;
  endfunction

  function automatic int lowest_free(input int w);
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      if (!m_valid[w][e]) return e;
    end
    return -1;
  endfunction

  function automatic int free_count(input int w);
    int count;
    count = 0;
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      if (!m_valid[w][e]) count++;
    end
    return count;
  endfunction

  // The other slot reads or writes the destination of slot s
  function automatic bit crossed(input int w, input int s);
    return m_fields[w][s].dst_valid && uses(m_fields[w][1-s], m_fields[w][s].dst);
  endfunction

  function automatic bit dep_empty(input int w, input int s);
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      if (m_dep[w][s][e]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic fields_t uop_fields(input uop_t uop);
    fields_t f;
    f.dst_valid = uop.dst_valid;
    f.dst       = int'(uop.dst);
    for (int k = 0; k < NUM_SRC; k++) begin
      f.src_valid[k] = uop.src_valid[k];
      f.src[k]       = int'(uop.src[k]);
    end
    return f;
  endfunction

  // Next state from the current state and the inputs now driven
  task automatic model_step();
    bit      freed [LW][PWT_ENTRIES];
    int      fw;
    int      fs;
    int      iw;
    int      is;
    int      tag;
    fields_t ff;
    bit      alloc;

    foreach (freed[w, e]) freed[w][e] = 1'b0;

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (wb_sb_release_valid_w[b]) begin
        int w;
        int e;
        w = int'(wb_sb_release_w[b].warp);
        e = int'(wb_sb_release_w[b].tag);
        if (!m_valid[w][e]) $fatal(1, "testbench released free entry %0d of warp %0d", e, w);
        m_lanes[w][e] -= int'(wb_sb_release_w[b].count);
        if (m_lanes[w][e] <= 0) begin
          freed[w][e] = 1'b1;
        end
      end
    end

    iw    = int'(sch_sb_issue_warp_i);
    is    = int'(sch_sb_issue_slot_i);
    tag   = int'(sch_sb_issue_tag_i);
    alloc = sch_sb_issue_valid_i && sch_sb_issue_alloc_i;
    fw    = int'(ib_sb_fill_warp_r);
    fs    = int'(ib_sb_fill_slot_r);
    ff    = uop_fields(ib_sb_fill_uop_r);

    // Fill sees valid entries and a same-cycle allocation, not freed entries
    if (ib_sb_fill_valid_r) begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        m_dep[fw][fs][e] = m_valid[fw][e] && !freed[fw][e] && uses(ff, m_reg[fw][e]);
      end
      if (alloc && iw == fw && uses(ff, int'(sch_sb_issue_dst_i))) begin
        m_dep[fw][fs][tag] = 1'b1;
        n_fill_issue++;
      end
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        if (freed[fw][e] && uses(ff, m_reg[fw][e])) n_fill_freed++;
      end
    end

    // Issue hands its entry to the other slot
    if (alloc) begin
      int o;
      o = 1 - is;
      if (!(ib_sb_fill_valid_r && fw == iw && fs == o) && uses(
              m_fields[iw][o], int'(sch_sb_issue_dst_i)
          )) begin
        m_dep[iw][o][tag] = 1'b1;
        if (t_slot[iw][o]) n_hand_over++;
      end
      m_valid[iw][tag] = 1'b1;
      m_reg[iw][tag]   = int'(sch_sb_issue_dst_i);
      m_lanes[iw][tag] = int'(sch_sb_issue_count_i);
    end

    if (ib_sb_fill_valid_r) m_fields[fw][fs] = ff;

    // Freed entries leave both slots
    foreach (freed[w, e]) begin
      if (freed[w][e]) begin
        m_valid[w][e] = 1'b0;
        for (int s = 0; s < SLOTS; s++) m_dep[w][s][e] = 1'b0;
      end
    end

    if (sch_sb_issue_valid_i) t_slot[iw][is] = 1'b0;
    if (ib_sb_fill_valid_r) t_slot[fw][fs] = 1'b1;
  endtask

  task automatic model_reset();
    foreach (m_valid[w, e]) begin
      m_valid[w][e] = 1'b0;
      m_reg[w][e]   = 0;
      m_lanes[w][e] = 0;
    end
    foreach (m_dep[w, s, e]) m_dep[w][s][e] = 1'b0;
    foreach (m_fields[w, s]) begin
      m_fields[w][s].dst_valid = 1'b0;
      m_fields[w][s].dst       = 0;
      for (int k = 0; k < NUM_SRC; k++) begin
        m_fields[w][s].src_valid[k] = 1'b0;
        m_fields[w][s].src[k]       = 0;
      end
    end
    foreach (t_slot[w, s]) t_slot[w][s] = 1'b0;
  endtask

  // ==========================================================================
  // Compare
  // ==========================================================================

  int errors;

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "too many mismatches");
  endtask

  task automatic check();
    for (int w = 0; w < LW; w++) begin
      int free_tag;
      bit any;
      free_tag = lowest_free(w);
      any      = 1'b0;
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        any |= m_valid[w][e];
        if (sb_wb_entry_valid_x[w][e] !== m_valid[w][e]) begin
          fail($sformatf(
               "warp %0d entry %0d valid %0b, model %0b",
               w,
               e,
               sb_wb_entry_valid_x[w][e],
               m_valid[w][e]
               ));
        end
        if (m_valid[w][e] && int'(dut.entry_lanes_q[w][e]) != m_lanes[w][e]) begin
          fail($sformatf(
               "warp %0d entry %0d lanes %0d, model %0d",
               w,
               e,
               dut.entry_lanes_q[w][e],
               m_lanes[w][e]
               ));
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        for (int e = 0; e < PWT_ENTRIES; e++) begin
          if (dut.dep_q[w][s][e] !== m_dep[w][s][e]) begin
            fail($sformatf(
                 "warp %0d slot %0d dep bit %0d is %0b, model %0b",
                 w,
                 s,
                 e,
                 dut.dep_q[w][s][e],
                 m_dep[w][s][e]
                 ));
          end
        end
        if (sb_sch_dep_clear_i[w][s] !== dep_empty(w, s)) begin
          fail($sformatf("warp %0d slot %0d dep_clear %0b", w, s, sb_sch_dep_clear_i[w][s]));
        end
        if (sb_sch_cross_i[w][s] !== crossed(w, s)) begin
          fail($sformatf(
               "warp %0d slot %0d cross %0b, model %0b", w, s, sb_sch_cross_i[w][s], crossed(w, s)
               ));
        end
      end
      if (sb_sch_free_valid_i[w] !== (free_tag >= 0)) begin
        fail($sformatf("warp %0d free_valid %0b", w, sb_sch_free_valid_i[w]));
      end
      if (sb_sch_free_two_i[w] !== (free_count(w) >= 2)) begin
        fail($sformatf("warp %0d free_two %0b with %0d free", w, sb_sch_free_two_i[w], free_count(w)
             ));
      end
      if (free_tag >= 0 && int'(sb_sch_free_tag_i[w]) != free_tag) begin
        fail($sformatf("warp %0d free_tag %0d, model %0d", w, sb_sch_free_tag_i[w], free_tag));
      end
      if (sb_wc_pending_x[w] !== any) begin
        fail($sformatf("warp %0d pending %0b", w, sb_wc_pending_x[w]));
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic idle();
    ib_sb_fill_valid_r    = 1'b0;
    ib_sb_fill_warp_r     = '0;
    ib_sb_fill_slot_r     = 1'b0;
    ib_sb_fill_uop_r      = '0;
    sch_sb_issue_valid_i  = 1'b0;
    sch_sb_issue_warp_i   = '0;
    sch_sb_issue_slot_i   = 1'b0;
    sch_sb_issue_alloc_i  = 1'b0;
    sch_sb_issue_dst_i    = '0;
    sch_sb_issue_tag_i    = '0;
    sch_sb_issue_count_i  = '0;
    wb_sb_release_valid_w = '0;
    wb_sb_release_w       = '0;
  endtask

  // One cycle with the inputs now driven
  task automatic step();
    model_step();
    @(negedge clk);
    check();
    idle();
  endtask

  function automatic uop_t make_uop(input bit dst_valid, input int dst, input bit [2:0] src_valid,
                                    input int src0, input int src1, input int src2);
    uop_t uop;
    uop           = '0;
    uop.unit      = UNIT_ALU;
    uop.dst_valid = dst_valid;
    uop.dst       = reg_t'(dst);
    uop.src_valid = src_valid;
    uop.src[0]    = reg_t'(src0);
    uop.src[1]    = reg_t'(src1);
    uop.src[2]    = reg_t'(src2);
    return uop;
  endfunction

  task automatic drive_fill(input int w, input int s, input uop_t uop);
    ib_sb_fill_valid_r = 1'b1;
    ib_sb_fill_warp_r  = warp_t'(w);
    ib_sb_fill_slot_r  = 1'(s);
    ib_sb_fill_uop_r   = uop;
  endtask

  // Destination and tag come from the slot, as the scheduler drives them
  task automatic drive_issue(input int w, input int s, input int count);
    sch_sb_issue_valid_i = 1'b1;
    sch_sb_issue_warp_i  = warp_t'(w);
    sch_sb_issue_slot_i  = 1'(s);
    sch_sb_issue_alloc_i = m_fields[w][s].dst_valid;
    sch_sb_issue_dst_i   = reg_t'(m_fields[w][s].dst);
    sch_sb_issue_tag_i   = tag_t'(lowest_free(w));
    sch_sb_issue_count_i = lane_count_t'(count);
  endtask

  task automatic drive_release(input int b, input int w, input int e, input int count);
    wb_sb_release_valid_w[b] = 1'b1;
    wb_sb_release_w[b].warp  = warp_t'(w);
    wb_sb_release_w[b].tag   = tag_t'(e);
    wb_sb_release_w[b].count = lane_count_t'(count);
  endtask

  task automatic expect_clear(input int w, input int s, input bit value, input string what);
    if (sb_sch_dep_clear_i[w][s] !== value) begin
      $fatal(1, "%s: warp %0d slot %0d dep_clear %0b, expected %0b", what, w, s,
             sb_sch_dep_clear_i[w][s], value);
    end
  endtask

  task automatic do_reset();
    idle();
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check();
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  task automatic directed();
    // Fill and issue of one warp in one cycle
    drive_fill(5, 0, make_uop(1, 3, 3'b000, 0, 0, 0));
    step();
    drive_issue(5, 0, 32);
    drive_fill(5, 1, make_uop(0, 0, 3'b001, 3, 0, 0));
    step();
    expect_clear(5, 1, 1'b0, "fill with same-cycle issue");
    drive_release(0, 5, 0, 32);
    step();
    expect_clear(5, 1, 1'b1, "release after fill with issue");

    // Fill with a same-cycle release to zero, then to a nonzero count
    drive_fill(6, 0, make_uop(1, 4, 3'b000, 0, 0, 0));
    step();
    drive_issue(6, 0, 8);
    step();
    drive_fill(6, 1, make_uop(0, 0, 3'b010, 0, 4, 0));
    drive_release(1, 6, 0, 8);
    step();
    expect_clear(6, 1, 1'b1, "fill with release to zero");
    drive_issue(6, 1, 1);
    drive_fill(6, 0, make_uop(1, 4, 3'b000, 0, 0, 0));
    step();
    drive_issue(6, 0, 8);
    step();
    drive_fill(6, 1, make_uop(0, 0, 3'b100, 0, 0, 4));
    drive_release(3, 6, 0, 3);
    step();
    expect_clear(6, 1, 1'b0, "fill with partial release");
    drive_release(2, 6, 0, 5);
    step();
    expect_clear(6, 1, 1'b1, "last release");

    // Two releases to one warp in one cycle
    drive_fill(7, 0, make_uop(1, 1, 3'b000, 0, 0, 0));
    step();
    drive_issue(7, 0, 4);
    drive_fill(7, 1, make_uop(1, 2, 3'b000, 0, 0, 0));
    step();
    drive_issue(7, 1, 6);
    drive_fill(7, 0, make_uop(0, 0, 3'b011, 1, 2, 0));
    step();
    expect_clear(7, 0, 1'b0, "waits on two entries");
    drive_release(0, 7, 0, 4);
    drive_release(2, 7, 1, 6);
    step();
    expect_clear(7, 0, 1'b1, "two releases in one cycle");
    if (sb_wc_pending_x[7] !== 1'b0) $fatal(1, "warp 7 still pending");
    drive_issue(7, 0, 1);
    step();

    // Release to zero of an entry the other slot waits on
    drive_fill(8, 0, make_uop(1, 9, 3'b000, 0, 0, 0));
    step();
    drive_fill(8, 1, make_uop(1, 10, 3'b001, 9, 0, 0));
    step();
    drive_issue(8, 0, 32);
    step();
    expect_clear(8, 1, 1'b0, "issue hands entry to other slot");
    drive_release(0, 8, 0, 16);
    step();
    expect_clear(8, 1, 1'b0, "half released");
    drive_release(3, 8, 0, 16);
    step();
    expect_clear(8, 1, 1'b1, "other slot released");
    drive_issue(8, 1, 2);
    step();
    drive_release(1, 8, 0, 2);
    step();

    // Write after write, at fill and at issue
    drive_fill(9, 0, make_uop(1, 5, 3'b000, 0, 0, 0));
    step();
    drive_issue(9, 0, 32);
    step();
    drive_fill(9, 1, make_uop(1, 5, 3'b000, 0, 0, 0));
    step();
    expect_clear(9, 1, 1'b0, "WAW at fill");
    drive_fill(9, 0, make_uop(1, 6, 3'b000, 0, 0, 0));
    drive_release(0, 9, 0, 32);
    step();
    expect_clear(9, 1, 1'b1, "WAW released");
    drive_issue(9, 0, 32);
    step();
    drive_fill(9, 0, make_uop(1, 6, 3'b000, 0, 0, 0));
    drive_issue(9, 1, 32);
    step();
    expect_clear(9, 0, 1'b0, "WAW behind an issued write");
    drive_release(0, 9, 0, 32);
    drive_release(1, 9, 1, 32);
    step();
    expect_clear(9, 0, 1'b1, "WAW released both");

    // Fill, issue and release to zero of one warp together
    drive_fill(10, 0, make_uop(1, 7, 3'b000, 0, 0, 0));
    step();
    drive_issue(10, 0, 2);
    step();
    drive_fill(10, 1, make_uop(1, 8, 3'b000, 0, 0, 0));
    step();
    drive_fill(10, 0, make_uop(0, 0, 3'b011, 7, 8, 0));
    drive_issue(10, 1, 32);
    drive_release(2, 10, 0, 2);
    step();
    if (!m_dep[10][0][1] || m_dep[10][0][0]) $fatal(1, "model: combined case wrong");
    expect_clear(10, 0, 1'b0, "combined case");
    drive_release(2, 10, 1, 32);
    step();
    expect_clear(10, 0, 1'b1, "combined case released");
    drive_issue(10, 0, 1);
    step();
    step();

    // Back-to-back issue of independent instructions of one warp
    drive_fill(11, 0, make_uop(1, 1, 3'b011, 2, 3, 0));
    step();
    drive_fill(11, 1, make_uop(1, 4, 3'b101, 5, 0, 6));
    step();
    if (sb_sch_cross_i[11] !== 2'b00) $fatal(1, "independent slots marked crossed");
    drive_issue(11, 0, 32);
    drive_fill(11, 0, make_uop(1, 7, 3'b001, 8, 0, 0));
    step();
    expect_clear(11, 1, 1'b1, "independent second instruction");
    drive_issue(11, 1, 32);
    step();
    expect_clear(11, 0, 1'b1, "independent third instruction");
    if (sb_sch_free_two_i[11] !== 1'b1) $fatal(1, "four free entries not reported as two");

    // Back-to-back blocked when the second reads the first's destination
    drive_fill(11, 1, make_uop(0, 0, 3'b010, 0, 7, 0));
    step();
    if (sb_sch_cross_i[11] !== 2'b01) $fatal(1, "reader of slot 0 destination not marked");
    drive_issue(11, 0, 16);
    step();
    expect_clear(11, 1, 1'b0, "reader behind a same-warp write");
    drive_release(0, 11, 0, 32);
    drive_release(1, 11, 1, 32);
    step();
    drive_release(2, 11, 2, 16);
    step();
    expect_clear(11, 1, 1'b1, "reader released");
    drive_issue(11, 1, 1);
    step();

    // Free-entry counts down to none
    for (int k = 0; k < PWT_ENTRIES; k++) begin
      drive_fill(12, k % 2, make_uop(1, 10 + k, 3'b000, 0, 0, 0));
      step();
      drive_issue(12, k % 2, 4);
      step();
    end
    if (sb_sch_free_valid_i[12] !== 1'b0 || sb_sch_free_two_i[12] !== 1'b0) begin
      $fatal(1, "full warp reports a free entry");
    end
    for (int k = 0; k < NUM_BANKS; k++) drive_release(k, 12, k, 4);
    step();
    for (int k = NUM_BANKS; k < PWT_ENTRIES; k++) drive_release(k - NUM_BANKS, 12, k, 4);
    step();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  function automatic uop_t random_uop();
    uop_t uop;
    uop           = '0;
    uop.unit      = UNIT_ALU;
    uop.dst_valid = ($urandom_range(0, 9) < 7);
    uop.dst       = reg_t'($urandom_range(0, REG_SPAN - 1));
    for (int k = 0; k < NUM_SRC; k++) begin
      uop.src_valid[k] = ($urandom_range(0, 1) == 1);
      uop.src[k]       = reg_t'($urandom_range(0, REG_SPAN - 1));
    end
    return uop;
  endfunction

  function automatic int random_warp();
    if ($urandom_range(0, 9) < 8) return $urandom_range(0, HOT_WARPS - 1);
    return $urandom_range(0, LW - 1);
  endfunction

  task automatic random_cycle();
    int iw;
    int is;
    int fw;
    int fs;
    bit taken[LW][PWT_ENTRIES];
    int per_warp[LW];

    iw = random_warp();
    is = $urandom_range(0, 1);
    if ($urandom_range(
            0, 9
        ) < 6 && t_slot[iw][is] && dep_empty(
            iw, is
        ) && (!m_fields[iw][is].dst_valid || lowest_free(
            iw
        ) >= 0)) begin
      drive_issue(iw, is, $urandom_range(1, NUM_LANES));
    end

    fw = random_warp();
    fs = $urandom_range(0, 1);
    if ($urandom_range(0, 9) < 6 && !t_slot[fw][fs]) begin
      uop_t uop;
      uop = random_uop();
      drive_fill(fw, fs, uop);
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        if (m_valid[fw][e] && uop.dst_valid && m_reg[fw][e] == int'(uop.dst)) n_waw++;
      end
    end

    foreach (taken[w, e]) taken[w][e] = 1'b0;
    foreach (per_warp[w]) per_warp[w] = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if ($urandom_range(0, 9) < 5) begin
        int w;
        int e;
        w = random_warp();
        e = $urandom_range(0, PWT_ENTRIES - 1);
        if (m_valid[w][e] && !taken[w][e]) begin
          int count;
          if ($urandom_range(0, 9) < 4) begin
            count = m_lanes[w][e];
          end else begin
            count = $urandom_range(1, m_lanes[w][e]);
          end
          drive_release(b, w, e, count);
          taken[w][e] = 1'b1;
          per_warp[w]++;
          if (per_warp[w] == 2) n_double_release++;
        end
      end
    end

    step();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int seeds[3];

    seeds            = '{32'h1, 32'h5eed_0002, 32'hc0de_0003};
    errors           = 0;
    cycle            = 0;
    n_fill_issue     = 0;
    n_fill_freed     = 0;
    n_double_release = 0;
    n_hand_over      = 0;
    n_waw            = 0;

    do_reset();
    directed();
    $display("directed cases done at cycle %0d", cycle);

    foreach (seeds[i]) begin
      void'($urandom(seeds[i]));
      do_reset();
      for (int c = 0; c < RANDOM_CYCLES; c++) begin
        random_cycle();
      end
      $display("seed %08h: %0d cycles", seeds[i], RANDOM_CYCLES);
    end

    $display("fill+issue %0d, fill+freed %0d, two releases %0d, hand-over %0d, WAW %0d",
             n_fill_issue, n_fill_freed, n_double_release, n_hand_over, n_waw);
    if (n_fill_issue == 0 || n_fill_freed == 0 || n_double_release == 0 || n_hand_over == 0 ||
        n_waw == 0) begin
      $fatal(1, "a same-cycle case was never reached by random traffic");
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
