// ============================================================================
// tb_writeback.sv : writeback unit testbench
// ============================================================================

module tb_writeback
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int BANK_ROWS = 512,
    parameter int SEED      = 7
);

  localparam int NUM_FIFOS = NUM_SCHED * NUM_PIPES;
  localparam int PIPE_ALU = 0;
  localparam int PIPE_LDST = 2;
  localparam int REGS_PER_WARP = 40;
  localparam int ROWS_PER_WARP = REGS_PER_WARP / NUM_BANKS;
  localparam int AGE_LIMIT = URGENT_WAIT + NUM_FIFOS - 1;
  localparam int SOURCE_LIMIT = 6;
  localparam longint WATCHDOG = 400000;

  // ==========================================================================
  // Records
  // ==========================================================================

  typedef struct {
    wb_t         wb;
    int          bank;
    int          row;
    lane_count_t count;
    bit          drop;
  } model_entry_t;

  typedef struct {
    longint cycle;
    int     fifo;
    int     bank;
    warp_t  warp;
    tag_t   tag;
    logic   urgent;
    logic   read_wanted;
  } write_record_t;

  typedef struct {
    longint cycle;
    int     fifo;
    warp_t  warp;
    tag_t   tag;
    logic   dropped;
  } accept_record_t;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic                                       clk;
  logic                                       rst_n;
  logic      [NUM_SCHED-1:0][  NUM_PIPES-1:0] pipe_ws_wb_valid_w;
  logic      [NUM_SCHED-1:0][  NUM_PIPES-1:0] ws_pipe_wb_ready_w;
  wb_t       [NUM_SCHED-1:0][  NUM_PIPES-1:0] pipe_ws_wb_w;
  row_t      [NUM_WARPS-1:0]                  wc_wb_reg_base_x;
  logic      [NUM_WARPS-1:0][PWT_ENTRIES-1:0] sb_wb_entry_valid_x;
  logic      [NUM_BANKS-1:0]                  wb_oc_urgent_c1;
  logic      [NUM_BANKS-1:0]                  oc_wb_read_grant_c1;
  logic      [NUM_BANKS-1:0]                  wb_rf_write_valid_c1;
  row_t      [NUM_BANKS-1:0]                  wb_rf_write_row_c1;
  mask_t     [NUM_BANKS-1:0]                  wb_rf_write_mask_c1;
  row_data_t [NUM_BANKS-1:0]                  wb_rf_write_data_c1;
  logic      [NUM_BANKS-1:0]                  wb_sb_release_valid_w;
  release_t  [NUM_BANKS-1:0]                  wb_sb_release_w;
  logic                                       wb_cr_perr_valid_x;

  yws_writeback #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_ws_wb_valid_w   (pipe_ws_wb_valid_w),
      .ws_pipe_wb_ready_w   (ws_pipe_wb_ready_w),
      .pipe_ws_wb_w         (pipe_ws_wb_w),
      .wc_wb_reg_base_x     (wc_wb_reg_base_x),
      .sb_wb_entry_valid_x  (sb_wb_entry_valid_x),
      .wb_oc_urgent_c1      (wb_oc_urgent_c1),
      .oc_wb_read_grant_c1  (oc_wb_read_grant_c1),
      .wb_rf_write_valid_c1 (wb_rf_write_valid_c1),
      .wb_rf_write_row_c1   (wb_rf_write_row_c1),
      .wb_rf_write_mask_c1  (wb_rf_write_mask_c1),
      .wb_rf_write_data_c1  (wb_rf_write_data_c1),
      .wb_sb_release_valid_w(wb_sb_release_valid_w),
      .wb_sb_release_w      (wb_sb_release_w),
      .wb_cr_perr_valid_x   (wb_cr_perr_valid_x)
  );

  // The register file registers the write at the end of C1 and applies it
  // in C2. These flops stand in for its bank registers.
  logic      [NUM_BANKS-1:0]                  write_valid_c2_q;
  row_t      [NUM_BANKS-1:0]                  write_row_c2_q;
  mask_t     [NUM_BANKS-1:0]                  write_mask_c2_q;
  row_data_t [NUM_BANKS-1:0]                  write_data_c2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_c2_q <= '0;
    end else begin
      write_valid_c2_q <= wb_rf_write_valid_c1;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_register
    always_ff @(posedge clk) begin
      if (wb_rf_write_valid_c1[b]) begin
        write_row_c2_q[b]  <= wb_rf_write_row_c1[b];
        write_mask_c2_q[b] <= wb_rf_write_mask_c1[b];
        write_data_c2_q[b] <= wb_rf_write_data_c1[b];
      end
    end
  end

  // ==========================================================================
  // Model state
  // ==========================================================================

  // Scoreboard entries and register ownership
  logic           [NUM_WARPS-1:0][PWT_ENTRIES-1:0] sb_valid;
  int                                              sb_remaining     [NUM_WARPS] [  PWT_ENTRIES];
  int                                              sb_reg           [NUM_WARPS] [  PWT_ENTRIES];
  bit                                              reg_busy         [NUM_WARPS] [REGS_PER_WARP];
  row_t                                            reg_base         [NUM_WARPS];

  // Architectural registers and bank RAM contents
  row_data_t                                       expected_data    [NUM_WARPS] [REGS_PER_WARP];
  mask_t                                           expected_known   [NUM_WARPS] [REGS_PER_WARP];
  row_data_t                                       bank_ram         [NUM_BANKS] [    BANK_ROWS];

  // Sources, FIFOs and heads
  wb_t                                             source_queue     [NUM_FIFOS] [            $];
  model_entry_t                                    model_fifo       [NUM_FIFOS] [            $];
  int                                              head_wait        [NUM_FIFOS];
  int                                              head_age         [NUM_FIFOS];
  bit                                              drive_valid      [NUM_FIFOS];

  // Selection of the previous cycle, resolved when its RAM write is seen
  bit                                              inflight         [NUM_FIFOS];
  bit                                              cand_was_valid   [NUM_FIFOS];
  bit                                              discard_prev     [NUM_FIFOS];
  model_entry_t                                    cand_prev        [NUM_FIFOS];
  bit                                              allowed_prev     [NUM_BANKS] [    NUM_FIFOS];
  bit                                              eligible_prev    [NUM_BANKS];
  bit                                              urgent_prev      [NUM_BANKS];
  bit                                              read_prev        [NUM_BANKS];
  wb_t                                             drive_item       [NUM_FIFOS];
  bit                                              perr_expected;

  // Logs
  longint                                          cycle;
  write_record_t                                   write_log        [        $];
  accept_record_t                                  accept_log       [        $];
  int                                              perr_pulses;
  int                                              drops;
  int                                              urgent_over_read;
  int                                              read_over_head;

  // Knobs
  bit                                              traffic_enable;
  int                                              issue_percent;
  int                                              valid_percent;
  int                                              read_percent;
  int                                              bogus_percent;
  logic           [NUM_BANKS-1:0]                  read_force;
  logic           [NUM_BANKS-1:0]                  read_want;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int bank_of(int warp, int register);
    return (register + warp) % NUM_BANKS;
  endfunction

  function automatic int row_of(int warp, int register);
    return int'(reg_base[warp]) + register / NUM_BANKS;
  endfunction

  function automatic int fifo_of(int sched, int pipe);
    return sched * NUM_PIPES + pipe;
  endfunction

  function automatic mask_t random_mask();
    mask_t mask;
    mask = ($urandom_range(3) == 0) ? '1 : mask_t'($urandom);
    if (mask == '0) mask = mask_t'(1) << $urandom_range(NUM_LANES - 1);
    return mask;
  endfunction

  function automatic row_data_t random_data();
    row_data_t data;
    for (int lane = 0; lane < NUM_LANES; lane++) data[lane] = $urandom;
    return data;
  endfunction

  // The candidate is the head, or the entry behind it while the head is
  // in flight to its RAM write. A full FIFO with a head in flight has room
  // in the next cycle, so fullness alone does not make that candidate urgent.
  function automatic int cand_index(int fifo);
    return inflight[fifo] ? 1 : 0;
  endfunction

  function automatic bit cand_valid(int fifo);
    return model_fifo[fifo].size() > cand_index(fifo);
  endfunction

  function automatic bit head_is_urgent(int fifo);
    if (!cand_valid(fifo) || model_fifo[fifo][cand_index(fifo)].drop) return 1'b0;
    return (model_fifo[fifo].size() == WB_FIFO_DEPTH && !inflight[fifo])
        || (head_wait[fifo] >= URGENT_WAIT);
  endfunction

  // Scoreboard allocation for one instruction
  function automatic void allocate(int warp, int tag, int register, mask_t mask, row_data_t data);
    sb_valid[warp][tag]      = 1'b1;
    sb_remaining[warp][tag]  = int'(popcount(mask));
    sb_reg[warp][tag]        = register;
    reg_busy[warp][register] = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (mask[lane]) expected_data[warp][register][lane] = data[lane];
    end
    expected_known[warp][register] |= mask;
  endfunction

  function automatic wb_t make_wb(int warp, int tag, int register, mask_t mask, row_data_t data);
    wb_t wb;
    wb.warp = warp_t'(warp);
    wb.tag  = tag_t'(tag);
    wb.dst  = reg_t'(register);
    wb.mask = mask;
    wb.data = data;
    return wb;
  endfunction

  // One random instruction, with LDST results split into lane groups
  function automatic void generate_instruction();
    int        warp;
    int        sched;
    int        tag;
    int        register;
    int        pipe;
    int        groups;
    mask_t     mask;
    mask_t     group_mask[4];
    wb_t       group_wb;
    row_data_t data;

    warp     = $urandom_range(NUM_WARPS - 1);
    sched    = warp % NUM_SCHED;
    register = $urandom_range(REGS_PER_WARP - 1);
    if (reg_busy[warp][register]) return;
    tag = -1;
    for (int t = PWT_ENTRIES - 1; t >= 0; t--) if (!sb_valid[warp][t]) tag = t;
    if (tag < 0) return;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (source_queue[fifo_of(sched, p)].size() >= SOURCE_LIMIT) return;
    end

    mask = random_mask();
    data = random_data();
    allocate(warp, tag, register, mask, data);
    pipe = $urandom_range(NUM_PIPES - 1);

    if (pipe != PIPE_LDST) begin
      source_queue[fifo_of(sched, pipe)].push_back(make_wb(warp, tag, register, mask, data));
      return;
    end

    groups = $urandom_range(1, 4);
    for (int g = 0; g < 4; g++) group_mask[g] = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (mask[lane]) group_mask[$urandom_range(groups-1)][lane] = 1'b1;
    end
    for (int g = 0; g < groups; g++) begin
      if (group_mask[g] != '0) begin
        // Some groups leave through another pipe of the same port
        pipe = ($urandom_range(4) == 0) ? $urandom_range(NUM_PIPES - 1) : PIPE_LDST;
        group_wb = make_wb(warp, tag, register, group_mask[g], data);
        source_queue[fifo_of(sched, pipe)].push_back(group_wb);
      end
    end
  endfunction

  // A writeback whose entry can never be valid
  function automatic void generate_bogus();
    int  fifo;
    int  warp;
    int  tag;
    wb_t wb;
    fifo = $urandom_range(NUM_FIFOS - 1);
    if (source_queue[fifo].size() >= SOURCE_LIMIT) return;
    if ($urandom_range(1) == 0) begin
      warp = $urandom_range(NUM_WARPS - 1);
      tag  = $urandom_range(PWT_ENTRIES, (1 << TAG_W) - 1);
    end else begin
      warp = $urandom_range(NUM_WARPS, (1 << WARP_W) - 1);
      tag  = $urandom_range(PWT_ENTRIES - 1);
    end
    wb = make_wb(warp, tag, $urandom_range(REGS_PER_WARP - 1), random_mask(), random_data());
    source_queue[fifo].push_back(wb);
  endfunction

  function automatic void clear_model();
    sb_valid = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      for (int r = 0; r < REGS_PER_WARP; r++) begin
        reg_busy[w][r]       = 1'b0;
        expected_known[w][r] = '0;
      end
    end
    for (int f = 0; f < NUM_FIFOS; f++) begin
      source_queue[f].delete();
      model_fifo[f].delete();
      head_wait[f]      = 0;
      head_age[f]       = 0;
      drive_valid[f]    = 1'b0;
      inflight[f]       = 1'b0;
      cand_was_valid[f] = 1'b0;
      discard_prev[f]   = 1'b0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      eligible_prev[b] = 1'b0;
      urgent_prev[b]   = 1'b0;
      read_prev[b]     = 1'b0;
      for (int f = 0; f < NUM_FIFOS; f++) allowed_prev[b][f] = 1'b0;
    end
    perr_expected = 1'b0;
  endfunction

  // ==========================================================================
  // Clock and drive
  // ==========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(negedge clk) begin
    if (rst_n && traffic_enable) begin
      if ($urandom_range(99) < issue_percent) generate_instruction();
      if ($urandom_range(99) < bogus_percent) generate_bogus();
    end

    // Collector model: a read goes ahead unless the bank is urgent
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_want[b] = read_force[b] || ($urandom_range(99) < read_percent);
    end
    oc_wb_read_grant_c1 = rst_n ? (read_want & ~wb_oc_urgent_c1) : '0;

    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        int f;
        f = fifo_of(s, p);
        if (rst_n && !drive_valid[f] && (source_queue[f].size() != 0) && ($urandom_range(
                99
            ) < valid_percent)) begin
          drive_item[f]  = source_queue[f].pop_front();
          drive_valid[f] = 1'b1;
        end
        pipe_ws_wb_valid_w[s][p] = drive_valid[f];
        pipe_ws_wb_w[s][p]       = drive_valid[f] ? drive_item[f] : wb_t'(random_data());
      end
    end

    sb_wb_entry_valid_x = sb_valid;
  end

  // ==========================================================================
  // Cycle check
  // ==========================================================================

  task automatic check_reset_outputs();
    if (ws_pipe_wb_ready_w != '0) $fatal(1, "ready high in reset");
    if (wb_rf_write_valid_c1 != '0) $fatal(1, "bank write in reset");
    if (wb_sb_release_valid_w != '0) $fatal(1, "release in reset");
    if (wb_oc_urgent_c1 != '0) $fatal(1, "urgent in reset");
    if (wb_cr_perr_valid_x) $fatal(1, "protocol error in reset");
  endtask

  task automatic check_cycle();
    logic         [NUM_BANKS-1:0] model_urgent;
    bit                           urgent_fifo  [NUM_FIFOS];
    bit                           selected     [NUM_FIFOS];
    bit                           pushed       [NUM_FIFOS];
    model_entry_t                 push_entry   [NUM_FIFOS];
    model_entry_t                 cand         [NUM_FIFOS];
    bit                           valid_now    [NUM_FIFOS];
    bit                           drop_now;

    drop_now = 1'b0;

    // RAM writes and releases of the previous cycle's selection (C2)
    for (int f = 0; f < NUM_FIFOS; f++) selected[f] = discard_prev[f];
    for (int b = 0; b < NUM_BANKS; b++) begin
      int found;
      if (write_valid_c2_q[b] !== eligible_prev[b]) begin
        $fatal(1, "cycle %0d: bank %0d write %b, expected %b", cycle, b, write_valid_c2_q[b],
               eligible_prev[b]);
      end
      if (wb_sb_release_valid_w[b] !== eligible_prev[b]) begin
        $fatal(1, "cycle %0d: bank %0d release %b, expected %b", cycle, b,
               wb_sb_release_valid_w[b], eligible_prev[b]);
      end
      if (!eligible_prev[b]) continue;

      found = -1;
      for (int f = 0; f < NUM_FIFOS; f++) begin
        if (!allowed_prev[b][f]) continue;
        if ((int'(write_row_c2_q[b]) == cand_prev[f].row) &&
            (write_mask_c2_q[b] == cand_prev[f].wb.mask) &&
            (write_data_c2_q[b] == cand_prev[f].wb.data) &&
            (wb_sb_release_w[b].warp == cand_prev[f].wb.warp) &&
            (wb_sb_release_w[b].tag == cand_prev[f].wb.tag) &&
            (wb_sb_release_w[b].count == cand_prev[f].count)) begin
          found = f;
        end
      end
      if (found < 0) begin
        $fatal(1, "cycle %0d: bank %0d write row %0d warp %0d tag %0d matches no eligible head",
               cycle, b, write_row_c2_q[b], wb_sb_release_w[b].warp, wb_sb_release_w[b].tag);
      end
      if (selected[found]) $fatal(1, "cycle %0d: FIFO %0d head written twice", cycle, found);
      selected[found] = 1'b1;
      if (urgent_prev[b] && read_prev[b]) urgent_over_read++;
      write_log.push_back('{cycle, found, b, wb_sb_release_w[b].warp, wb_sb_release_w[b].tag,
                          urgent_prev[b], read_prev[b]});

      // Bank RAM
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (write_mask_c2_q[b][lane]) begin
          bank_ram[b][write_row_c2_q[b]][lane] = write_data_c2_q[b][lane];
        end
      end

      // Release in the cycle of the RAM write
      begin
        int warp;
        int tag;
        warp = int'(cand_prev[found].wb.warp);
        tag  = int'(cand_prev[found].wb.tag);
        sb_remaining[warp][tag] -= int'(cand_prev[found].count);
        if (sb_remaining[warp][tag] < 0) $fatal(1, "warp %0d tag %0d over-released", warp, tag);
        if (sb_remaining[warp][tag] == 0) begin
          sb_valid[warp][tag] = 1'b0;
          reg_busy[warp][sb_reg[warp][tag]] = 1'b0;
        end
      end
    end

    // Head wait of the previous cycle, and the fairness bound
    for (int f = 0; f < NUM_FIFOS; f++) begin
      if (selected[f] || !cand_was_valid[f]) begin
        head_wait[f] = 0;
        head_age[f]  = 0;
      end else begin
        if (head_wait[f] < URGENT_WAIT) head_wait[f]++;
        head_age[f]++;
        if (head_age[f] > AGE_LIMIT) begin
          $fatal(1, "cycle %0d: FIFO %0d head waited %0d cycles", cycle, f, head_age[f]);
        end
      end
      inflight[f] = selected[f];
    end

    // Candidates and urgency from model state (C1)
    model_urgent = '0;
    for (int f = 0; f < NUM_FIFOS; f++) begin
      valid_now[f]   = cand_valid(f);
      urgent_fifo[f] = head_is_urgent(f);
      pushed[f]      = 1'b0;
      if (valid_now[f]) cand[f] = model_fifo[f][cand_index(f)];
      if (urgent_fifo[f]) model_urgent[cand[f].bank] = 1'b1;
    end
    if (wb_oc_urgent_c1 !== model_urgent) begin
      $fatal(1, "cycle %0d: urgent %b, expected %b", cycle, wb_oc_urgent_c1, model_urgent);
    end

    // Ready and entry
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        int  f;
        bit  entry_ok;
        wb_t wb;
        f = fifo_of(s, p);
        // A full FIFO whose head is written this cycle takes a writeback too
        if (ws_pipe_wb_ready_w[s][p] !== ((model_fifo[f].size() < WB_FIFO_DEPTH) || inflight[f])) begin
          $fatal(1, "cycle %0d: FIFO %0d ready %b with %0d entries", cycle, f,
                 ws_pipe_wb_ready_w[s][p], model_fifo[f].size());
        end
        if (pipe_ws_wb_valid_w[s][p] && ws_pipe_wb_ready_w[s][p]) begin
          wb = pipe_ws_wb_w[s][p];
          entry_ok = (int'(wb.warp) < NUM_WARPS) && (int'(wb.tag) < PWT_ENTRIES) &&
                     sb_wb_entry_valid_x[wb.warp][wb.tag];
          accept_log.push_back('{cycle, f, wb.warp, wb.tag, !entry_ok});
          // A dropped writeback still takes a FIFO place until it leaves
          pushed[f]           = 1'b1;
          push_entry[f].wb    = wb;
          push_entry[f].bank  = bank_of(int'(wb.warp), int'(wb.dst));
          push_entry[f].row   = entry_ok ? row_of(int'(wb.warp), int'(wb.dst)) : 0;
          push_entry[f].count = popcount(wb.mask);
          push_entry[f].drop  = !entry_ok;
          if (!entry_ok) begin
            drop_now = 1'b1;
            drops++;
          end
          drive_valid[f] = 1'b0;
        end
      end
    end

    // Bank write selection (C1), seen at the RAM in the next cycle
    for (int f = 0; f < NUM_FIFOS; f++) begin
      discard_prev[f]   = valid_now[f] && cand[f].drop;
      cand_was_valid[f] = valid_now[f];
      if (valid_now[f]) cand_prev[f] = cand[f];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit any_target;
      any_target = 1'b0;
      for (int f = 0; f < NUM_FIFOS; f++) begin
        allowed_prev[b][f] = valid_now[f] && !cand[f].drop && cand[f].bank == b
                          && (!model_urgent[b] || urgent_fifo[f]);
        if (valid_now[f] && !cand[f].drop && cand[f].bank == b) any_target = 1'b1;
      end
      eligible_prev[b] = any_target && (!oc_wb_read_grant_c1[b] || model_urgent[b]);
      urgent_prev[b]   = model_urgent[b];
      read_prev[b]     = read_want[b];
      if (any_target && !eligible_prev[b]) read_over_head++;
    end

    // Heads in flight leave at the end of their RAM write cycle
    for (int f = 0; f < NUM_FIFOS; f++) begin
      if (inflight[f]) void'(model_fifo[f].pop_front());
      if (pushed[f]) model_fifo[f].push_back(push_entry[f]);
    end

    // Protocol error, one cycle after the drop
    if (wb_cr_perr_valid_x !== perr_expected) begin
      $fatal(1, "cycle %0d: protocol error %b, expected %b", cycle, wb_cr_perr_valid_x,
             perr_expected);
    end
    if (wb_cr_perr_valid_x) perr_pulses++;
    perr_expected = drop_now;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_cycle();
    end else begin
      check_reset_outputs();
    end
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_quiet();
    traffic_enable = 1'b0;
    issue_percent  = 0;
    bogus_percent  = 0;
    valid_percent  = 100;
    read_percent   = 0;
    read_force     = '0;
  endtask

  function automatic bit idle();
    if (sb_valid != '0) return 1'b0;
    for (int f = 0; f < NUM_FIFOS; f++) begin
      if (source_queue[f].size() != 0 || model_fifo[f].size() != 0 || drive_valid[f]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(string name);
    int waited;
    traffic_enable = 1'b0;
    bogus_percent = 0;
    waited = 0;
    while (!idle()) begin
      @(negedge clk);
      waited++;
      if (waited > 5000) $fatal(1, "%s: traffic did not drain", name);
    end
    repeat (3) @(negedge clk);
  endtask

  task automatic check_registers(string name);
    for (int w = 0; w < NUM_WARPS; w++) begin
      for (int r = 0; r < REGS_PER_WARP; r++) begin
        int bank;
        int row;
        bank = bank_of(w, r);
        row  = row_of(w, r);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (expected_known[w][r][lane] &&
              (bank_ram[bank][row][lane] !== expected_data[w][r][lane])) begin
            $fatal(1, "%s: warp %0d r%0d lane %0d reads %h, expected %h", name, w, r, lane,
                   bank_ram[bank][row][lane], expected_data[w][r][lane]);
          end
        end
      end
    end
  endtask

  function automatic longint accept_cycle(int warp, int tag);
    for (int i = accept_log.size() - 1; i >= 0; i--) begin
      if (accept_log[i].warp == warp_t'(warp) && accept_log[i].tag == tag_t'(tag)) begin
        return accept_log[i].cycle;
      end
    end
    return -1;
  endfunction

  // Write cycles of one entry, oldest first
  task automatic wait_writes(int warp, int tag, int count, output longint cycles[$]);
    int waited;
    waited = 0;
    forever begin
      cycles.delete();
      foreach (write_log[i]) begin
        if (write_log[i].warp == warp_t'(warp) && write_log[i].tag == tag_t'(tag)) begin
          cycles.push_back(write_log[i].cycle);
        end
      end
      if (cycles.size() >= count) break;
      @(negedge clk);
      waited++;
      if (waited > 200) $fatal(1, "warp %0d tag %0d not written", warp, tag);
    end
  endtask

  // First register of a warp that lands on a bank
  function automatic int register_on_bank(int warp, int bank, int index);
    return ((bank - warp % NUM_BANKS + NUM_BANKS) % NUM_BANKS) + index * NUM_BANKS;
  endfunction

  // --------------------------------------------------------------------------
  // Young head against reads, then an idle bank
  // --------------------------------------------------------------------------

  task automatic test_young_head();
    longint    cycles   [$];
    longint    accepted;
    int        warp;
    int        register;
    int        bank;
    mask_t     mask;
    row_data_t data;

    set_quiet();
    warp = 2 * NUM_SCHED;
    bank = 1;

    // Reads on the bank every cycle
    register = register_on_bank(warp, bank, 0);
    mask = '1;
    data = random_data();
    read_force[bank] = 1'b1;
    allocate(warp, 0, register, mask, data);
    source_queue[fifo_of(0, PIPE_ALU)].push_back(make_wb(warp, 0, register, mask, data));
    wait_writes(warp, 0, 1, cycles);
    accepted = accept_cycle(warp, 0);
    if (cycles[0] != accepted + 2 + longint'(URGENT_WAIT)) begin
      $fatal(1, "young head: written %0d cycles after entry, expected %0d", cycles[0] - accepted,
             2 + URGENT_WAIT);
    end
    drain("young head");

    // Idle bank
    register = register_on_bank(warp, bank, 1);
    data = random_data();
    read_force = '0;
    write_log.delete();
    allocate(warp, 1, register, mask, data);
    source_queue[fifo_of(0, PIPE_ALU)].push_back(make_wb(warp, 1, register, mask, data));
    wait_writes(warp, 1, 1, cycles);
    accepted = accept_cycle(warp, 1);
    if (cycles[0] != accepted + 2) begin
      $fatal(1, "idle bank: written %0d cycles after entry, expected 2", cycles[0] - accepted);
    end
    drain("idle bank");
    $display("young head: read wins for %0d cycles, idle bank writes two cycles after entry",
             URGENT_WAIT);
  endtask

  // --------------------------------------------------------------------------
  // Full FIFO under a bank read every cycle
  // --------------------------------------------------------------------------

  task automatic test_full_fifo();
    longint    cycles       [            $];
    longint    first_accept;
    longint    written      [WB_FIFO_DEPTH];
    int        warp;
    int        bank;
    row_data_t data;

    set_quiet();
    warp = 3 * NUM_SCHED;
    bank = NUM_BANKS - 1;
    read_force[bank] = 1'b1;
    write_log.delete();
    accept_log.delete();

    for (int i = 0; i < WB_FIFO_DEPTH; i++) begin
      int register;
      register = register_on_bank(warp, bank, i);
      data = random_data();
      allocate(warp, i, register, '1, data);
      source_queue[fifo_of(0, PIPE_LDST)].push_back(make_wb(warp, i, register, '1, data));
    end
    for (int i = 0; i < WB_FIFO_DEPTH; i++) begin
      wait_writes(warp, i, 1, cycles);
      written[i] = cycles[0];
    end
    first_accept = accept_cycle(warp, 0);
    for (int i = 1; i < WB_FIFO_DEPTH; i++) begin
      if (accept_cycle(warp, i) != first_accept + longint'(i))
        $fatal(1, "full FIFO: entries not back to back");
    end

    // The full FIFO wins at once, then each new head waits out the limit
    if (written[0] != first_accept + longint'(WB_FIFO_DEPTH) + 1) begin
      $fatal(1, "full FIFO: first write %0d cycles after entry, expected %0d",
             written[0] - first_accept, WB_FIFO_DEPTH + 1);
    end
    for (int i = 1; i < WB_FIFO_DEPTH; i++) begin
      if (written[i] != written[i-1] + 1 + longint'(URGENT_WAIT)) begin
        $fatal(1, "full FIFO: write %0d came %0d cycles after the previous one", i,
               written[i] - written[i-1]);
      end
    end
    drain("full FIFO");
    read_force = '0;
    $display("full FIFO: write wins when full, then every %0d cycles", 1 + URGENT_WAIT);
  endtask

  // --------------------------------------------------------------------------
  // Two FIFOs write lane groups of one register
  // --------------------------------------------------------------------------

  task automatic test_lane_groups();
    longint    cycles   [$];
    int        warp;
    int        register;
    int        bank;
    int        row;
    mask_t     low;
    row_data_t data;

    set_quiet();
    warp     = 5 * NUM_SCHED;
    register = 7;
    bank     = bank_of(warp, register);
    row      = row_of(warp, register);
    low      = mask_t'({(NUM_LANES / 2) {1'b1}});
    data     = random_data();
    write_log.delete();

    allocate(warp, 2, register, '1, data);
    source_queue[fifo_of(0, PIPE_ALU)].push_back(make_wb(warp, 2, register, low, data));
    source_queue[fifo_of(0, PIPE_LDST)].push_back(make_wb(warp, 2, register, ~low, data));
    wait_writes(warp, 2, 2, cycles);
    if (cycles[1] != cycles[0] + 1) $fatal(1, "lane groups: writes not in consecutive cycles");
    drain("lane groups");
    if (sb_valid[warp][2]) $fatal(1, "lane groups: entry still pending");
    if (bank_ram[bank][row] !== data) $fatal(1, "lane groups: register not merged");
    $display("lane groups: two FIFOs merged one register");
  endtask

  // --------------------------------------------------------------------------
  // Every FIFO of every port aims at one bank
  // --------------------------------------------------------------------------

  task automatic test_ports_one_bank();
    localparam int PER_FIFO = 2;
    longint cycles     [        $];
    longint written    [        $];
    int     bank;
    int     fifo_writes[NUM_FIFOS];

    set_quiet();
    bank = NUM_BANKS / 2;
    write_log.delete();
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        int warp;
        warp = NUM_SCHED * (6 + p) + s;
        for (int i = 0; i < PER_FIFO; i++) begin
          int        register;
          row_data_t data;
          register = register_on_bank(warp, bank, i);
          data     = random_data();
          allocate(warp, i, register, '1, data);
          source_queue[fifo_of(s, p)].push_back(make_wb(warp, i, register, '1, data));
        end
      end
    end
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        for (int i = 0; i < PER_FIFO; i++) begin
          wait_writes(NUM_SCHED * (6 + p) + s, i, 1, cycles);
          written.push_back(cycles[0]);
        end
      end
    end
    drain("ports on one bank");

    // One write per cycle with no gap, and every FIFO written
    written.sort();
    for (int i = 1; i < written.size(); i++) begin
      if (written[i] != written[i-1] + 1) begin
        $fatal(1, "ports on one bank: write %0d came %0d cycles after the previous one", i,
               written[i] - written[i-1]);
      end
    end
    foreach (fifo_writes[f]) fifo_writes[f] = 0;
    foreach (write_log[i]) fifo_writes[write_log[i].fifo]++;
    foreach (fifo_writes[f]) begin
      if (fifo_writes[f] != PER_FIFO) begin
        $fatal(1, "ports on one bank: FIFO %0d wrote %0d times, expected %0d", f, fifo_writes[f],
               PER_FIFO);
      end
    end
    $display("ports on one bank: %0d FIFOs wrote %0d entries on consecutive cycles", NUM_FIFOS,
             written.size());
  endtask

  // --------------------------------------------------------------------------
  // Writeback to a free entry
  // --------------------------------------------------------------------------

  task automatic test_free_entry();
    int pulses;
    int dropped;
    int writes;

    set_quiet();
    pulses  = perr_pulses;
    dropped = drops;
    writes  = write_log.size();

    source_queue[fifo_of(0, PIPE_ALU)].push_back(make_wb(4, 3, 9, '1, random_data()));
    source_queue[fifo_of(0, PIPE_LDST)].push_back(make_wb(4, 7, 9, '1, random_data()));
    source_queue[fifo_of(NUM_SCHED-1, PIPE_ALU)].push_back(make_wb(50, 1, 9, '1, random_data()));
    drain("free entry");
    repeat (20) @(negedge clk);
    if (drops - dropped != 3) $fatal(1, "free entry: %0d drops, expected 3", drops - dropped);
    if (perr_pulses == pulses) $fatal(1, "free entry: no protocol error reported");
    if (write_log.size() != writes) $fatal(1, "free entry: dropped writeback reached a bank");
    $display("free entry: 3 writebacks dropped, %0d error pulses", perr_pulses - pulses);
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------

  task automatic run_random(string name, int cycles, int issue, int valid, int read, int bogus,
                            bit mid_reset);
    set_quiet();
    issue_percent  = issue;
    valid_percent  = valid;
    read_percent   = read;
    bogus_percent  = bogus;
    traffic_enable = 1'b1;
    repeat (cycles) @(negedge clk);
    if (mid_reset) begin
      apply_reset(3);
      traffic_enable = 1'b1;
      repeat (cycles) @(negedge clk);
    end
    drain(name);
    check_registers(name);
    $display("%s: %0d writes, %0d urgent over a read, %0d heads held by a read", name,
             write_log.size(), urgent_over_read, read_over_head);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    cycle               = 0;
    perr_pulses         = 0;
    drops               = 0;
    urgent_over_read    = 0;
    read_over_head      = 0;
    rst_n               = 1'b0;
    pipe_ws_wb_valid_w  = '0;
    pipe_ws_wb_w        = '0;
    oc_wb_read_grant_c1 = '0;
    read_force          = '0;
    set_quiet();

    // Warp rows placed in a shuffled order
    begin
      int order[NUM_WARPS];
      foreach (order[w]) order[w] = w;
      order.shuffle();
      foreach (order[w]) begin
        reg_base[w]         = row_t'(order[w] * ROWS_PER_WARP);
        wc_wb_reg_base_x[w] = reg_base[w];
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int r = 0; r < BANK_ROWS; r++) bank_ram[b][r] = 'x;
    end

    clear_model();
    sb_wb_entry_valid_x = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_young_head();
    test_full_fifo();
    test_lane_groups();
    test_ports_one_bank();
    test_free_entry();

    write_log.delete();
    run_random("random idle banks", 3000, 60, 80, 0, 2, 1'b0);
    write_log.delete();
    run_random("random light reads", 3000, 70, 70, 30, 2, 1'b0);
    write_log.delete();
    run_random("random heavy reads", 3000, 80, 90, 85, 2, 1'b1);
    write_log.delete();
    run_random("random reads every cycle", 3000, 90, 100, 100, 1, 1'b0);
    if (urgent_over_read == 0 || read_over_head == 0)
      $fatal(1, "random traffic missed a contention case");
    check_registers("final");

    $display("TEST PASSED");
    $finish;
  end

endmodule
