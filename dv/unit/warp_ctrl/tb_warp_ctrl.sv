// ============================================================================
// tb_warp_ctrl.sv : warp control unit testbench with reference model
// ============================================================================

module tb_warp_ctrl;

  import yws_pkg::*;

  parameter int NUM_SCHED = 2;

  localparam int NUM_END = 2 * NUM_SCHED;
  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG = 400000;

  typedef enum int {
    M_FREE,
    M_ACTIVE,
    M_BARRIER,
    M_DRAIN,
    M_REPORT
  } model_state_e;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                       clk;
  logic                       rst_n;

  logic                       cta_ws_launch_valid_x;
  logic                       ws_cta_launch_ready_x;
  launch_t                    cta_ws_launch_x;
  logic                       ws_cta_retire_valid_x;
  logic                       cta_ws_retire_ready_x;
  retire_t                    ws_cta_retire_x;
  logic                       wc_launch_valid_x;
  launch_t                    wc_launch_x;
  logic       [NUM_WARPS-1:0] wc_active_x;
  logic       [NUM_WARPS-1:0] wc_fetch_enable_x;
  row_t       [NUM_WARPS-1:0] wc_reg_base_x;
  reg_count_t [NUM_WARPS-1:0] wc_reg_count_x;
  logic       [NUM_SCHED-1:0] sch_wc_bar_valid_i;
  warp_t      [NUM_SCHED-1:0] sch_wc_bar_warp_i;
  logic       [NUM_SCHED-1:0] sch_wc_fault_valid_x;
  fault_t     [NUM_SCHED-1:0] sch_wc_fault_x;
  logic       [NUM_SCHED-1:0] rs_wc_finish_valid_x;
  fault_t     [NUM_SCHED-1:0] rs_wc_finish_x;
  logic       [NUM_WARPS-1:0] oc_wc_cu_held_x;
  logic       [NUM_WARPS-1:0] sb_wc_pending_x;
  logic       [NUM_WARPS-1:0] ib_wc_fetch_busy_x;
  logic                       wc_cr_fault_valid_x;
  retire_t                    wc_cr_fault_x;

  yws_warp_ctrl #(
      .NUM_SCHED(NUM_SCHED)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cta_ws_launch_valid_x(cta_ws_launch_valid_x),
      .ws_cta_launch_ready_x(ws_cta_launch_ready_x),
      .cta_ws_launch_x      (cta_ws_launch_x),
      .ws_cta_retire_valid_x(ws_cta_retire_valid_x),
      .cta_ws_retire_ready_x(cta_ws_retire_ready_x),
      .ws_cta_retire_x      (ws_cta_retire_x),
      .wc_launch_valid_x    (wc_launch_valid_x),
      .wc_launch_x          (wc_launch_x),
      .wc_active_x          (wc_active_x),
      .wc_fetch_enable_x    (wc_fetch_enable_x),
      .wc_reg_base_x        (wc_reg_base_x),
      .wc_reg_count_x       (wc_reg_count_x),
      .sch_wc_bar_valid_i   (sch_wc_bar_valid_i),
      .sch_wc_bar_warp_i    (sch_wc_bar_warp_i),
      .sch_wc_fault_valid_x (sch_wc_fault_valid_x),
      .sch_wc_fault_x       (sch_wc_fault_x),
      .rs_wc_finish_valid_x (rs_wc_finish_valid_x),
      .rs_wc_finish_x       (rs_wc_finish_x),
      .oc_wc_cu_held_x      (oc_wc_cu_held_x),
      .sb_wc_pending_x      (sb_wc_pending_x),
      .ib_wc_fetch_busy_x   (ib_wc_fetch_busy_x),
      .wc_cr_fault_valid_x  (wc_cr_fault_valid_x),
      .wc_cr_fault_x        (wc_cr_fault_x)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Reference model state
  // ==========================================================================

  int unsigned  cycle;

  model_state_e m_state           [NUM_WARPS];
  int           m_cta             [NUM_WARPS];
  int           m_reg_base        [NUM_WARPS];
  int           m_reg_count       [NUM_WARPS];
  status_e      m_status          [NUM_WARPS];
  pc_t          m_pc              [NUM_WARPS];
  bit           m_log_expect      [NUM_WARPS];
  int           m_log_cycle       [NUM_WARPS];
  int           m_report_from     [NUM_WARPS];

  bit           m_busy            [CTA_SLOTS];
  int           m_warps           [CTA_SLOTS];
  int           m_arrivals        [CTA_SLOTS];
  int           m_finished        [CTA_SLOTS];
  int           m_retired         [CTA_SLOTS];

  // Registered launch and events, applied or counted one cycle later
  bit           m_launch_valid;
  launch_t      m_launch;
  bit           m_arrival_valid   [NUM_SCHED];
  int           m_arrival_warp    [NUM_SCHED];
  bit           m_finish_valid;
  int           m_finish_cta;

  bit           retire_prev_valid;
  bit           retire_prev_fire;
  int           retire_prev_warp;
  int           retire_count;
  int           fault_log_count;
  int           release_count;
  int           launch_count;
  int           retire_log        [        $];

  bit           launch_taken;

  // Stimulus state
  bit           random_mode;
  bit           creating;
  bit           warp_owned        [NUM_WARPS];
  bit           slot_owned        [CTA_SLOTS];
  int           bars_left         [NUM_WARPS];
  int unsigned  drain_until       [NUM_WARPS] [3];
  launch_t      launch_queue      [        $];
  int           retire_ready_pct;


  task automatic fail(input string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_warp_ctrl failed");
  endtask

  task automatic model_reset();
    for (int w = 0; w < NUM_WARPS; w++) begin
      m_state[w]       = M_FREE;
      m_cta[w]         = 0;
      m_reg_base[w]    = 0;
      m_reg_count[w]   = 0;
      m_status[w]      = STATUS_EXIT;
      m_pc[w]          = '0;
      m_log_expect[w]  = 1'b0;
      m_log_cycle[w]   = 0;
      m_report_from[w] = 0;
    end
    for (int c = 0; c < CTA_SLOTS; c++) begin
      m_busy[c]     = 1'b0;
      m_warps[c]    = 0;
      m_arrivals[c] = 0;
      m_finished[c] = 0;
      m_retired[c]  = 0;
    end
    retire_prev_valid = 1'b0;
    retire_prev_fire  = 1'b0;
    retire_prev_warp  = -1;
    m_launch_valid    = 1'b0;
    m_launch          = '0;
    m_finish_valid    = 1'b0;
    m_finish_cta      = 0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      m_arrival_valid[s] = 1'b0;
      m_arrival_warp[s]  = 0;
    end
  endtask

  function automatic bit launch_pending(input int w);
    return m_launch_valid && int'(m_launch.warp) == w;
  endfunction

  function automatic bit drain_clear(input int w);
    return !oc_wc_cu_held_x[w] && !sb_wc_pending_x[w] && !ib_wc_fetch_busy_x[w];
  endfunction

  // ==========================================================================
  // Output checks against the model
  // ==========================================================================

  task automatic check_outputs();
    int w;
    bit new_offer;
    bit any_drain;

    // Warp table outputs
    for (int v = 0; v < NUM_WARPS; v++) begin
      if (wc_active_x[v] != (m_state[v] == M_ACTIVE)) begin
        fail($sformatf("wc_active_x[%0d]=%0b, model state %s", v, wc_active_x[v], m_state[v].name()
             ));
      end
      if (wc_fetch_enable_x[v] != (m_state[v] inside {M_ACTIVE, M_BARRIER})) begin
        fail(
            $sformatf(
            "wc_fetch_enable_x[%0d]=%0b, model state %s", v, wc_fetch_enable_x[v], m_state[v].name()
            ));
      end
      if (m_state[v] != M_FREE &&
          (int'(wc_reg_base_x[v]) != m_reg_base[v] ||
           int'(wc_reg_count_x[v]) != m_reg_count[v])) begin
        fail($sformatf("warp %0d register base or count differs", v));
      end
    end

    // Launch handshake
    if (cta_ws_launch_valid_x) begin
      w = int'(cta_ws_launch_x.warp);
      if (ws_cta_launch_ready_x != (m_state[w] == M_FREE && !launch_pending(w))) begin
        fail($sformatf(
             "launch ready %0b for warp %0d in state %s, launch pending %0b",
             ws_cta_launch_ready_x,
             w,
             m_state[w].name(),
             launch_pending(
                 w
             )
             ));
      end
    end
    if (wc_launch_valid_x != m_launch_valid) begin
      fail("wc_launch_valid_x is not the launch taken in the previous cycle");
    end
    if (wc_launch_valid_x && wc_launch_x != m_launch) begin
      fail("wc_launch_x differs from the launch taken in the previous cycle");
    end

    // Retire record
    if (ws_cta_retire_valid_x) begin
      w = int'(ws_cta_retire_x.warp);
      if (m_state[w] != M_REPORT) begin
        fail($sformatf("retire offered for warp %0d in state %s", w, m_state[w].name()));
      end
      if (int'(ws_cta_retire_x.cta) != m_cta[w] ||
          ws_cta_retire_x.status != m_status[w] ||
          ws_cta_retire_x.pc != m_pc[w]) begin
        fail($sformatf("retire record of warp %0d differs from the model", w));
      end
      if (m_log_expect[w]) begin
        fail($sformatf("warp %0d offered for retire before its fault was logged", w));
      end
      new_offer = !retire_prev_valid || retire_prev_fire;
      if (new_offer) begin
        for (int v = 0; v < w; v++) begin
          if (m_state[v] == M_REPORT && m_report_from[v] < int'(cycle) &&
              !m_log_expect[v] &&
              (m_status[v] == STATUS_EXIT || m_log_cycle[v] < int'(cycle)) &&
              !(retire_prev_fire && v == retire_prev_warp)) begin
            fail($sformatf("retire offered warp %0d while lower warp %0d waits", w, v));
          end
        end
      end
    end

    // Fault log
    if (wc_cr_fault_valid_x) begin
      w = int'(wc_cr_fault_x.warp);
      if (!m_log_expect[w]) begin
        fail($sformatf("unexpected fault log for warp %0d", w));
      end
      if (int'(wc_cr_fault_x.cta) != m_cta[w] ||
          wc_cr_fault_x.status != m_status[w] ||
          wc_cr_fault_x.pc != m_pc[w]) begin
        fail($sformatf("fault log record of warp %0d differs from the model", w));
      end
      m_log_expect[w] = 1'b0;
      m_log_cycle[w]  = int'(cycle);
      fault_log_count++;
    end

    // Drain choice
    any_drain = 1'b0;
    for (int v = 0; v < NUM_WARPS; v++) begin
      if (m_state[v] == M_DRAIN && drain_clear(v)) any_drain = 1'b1;
      if (u_dut.drain_select_x[v] && !(m_state[v] == M_DRAIN && drain_clear(v))) begin
        fail($sformatf("warp %0d left DRAIN while not drained", v));
      end
    end
    if (any_drain != (|u_dut.drain_select_x)) begin
      fail("a drained warp was not moved to REPORT");
    end
    if (!$onehot0(u_dut.drain_select_x)) fail("more than one warp left DRAIN");

    // CTA counts
    for (int c = 0; c < CTA_SLOTS; c++) begin
      if (u_dut.cta_busy_q[c] != m_busy[c]) begin
        fail($sformatf("CTA slot %0d busy %0b, model %0b", c, u_dut.cta_busy_q[c], m_busy[c]));
      end
      if (m_busy[c] && (int'(u_dut.cta_warps_q[c]) != m_warps[c] ||
                        int'(u_dut.cta_arrivals_q[c]) != m_arrivals[c] ||
                        int'(u_dut.cta_finished_q[c]) != m_finished[c] ||
                        int'(u_dut.cta_retired_q[c]) != m_retired[c])) begin
        fail($sformatf(
             "CTA slot %0d counts differ: arrivals %0d/%0d finished %0d/%0d",
             c,
             u_dut.cta_arrivals_q[c],
             m_arrivals[c],
             u_dut.cta_finished_q[c],
             m_finished[c]
             ));
      end
    end
  endtask

  // ==========================================================================
  // Model step
  // ==========================================================================

  task automatic model_step();
    model_state_e n_state     [NUM_WARPS];
    bit           n_busy      [CTA_SLOTS];
    int           n_warps     [CTA_SLOTS];
    int           n_arrivals  [CTA_SLOTS];
    int           n_finished  [CTA_SLOTS];
    int           n_retired   [CTA_SLOTS];
    bit           release_c   [CTA_SLOTS];
    bit           last_c      [CTA_SLOTS];
    bit           retire_fire;
    int           w;
    int           c;
    fault_t       record;

    n_state = m_state;
    for (int k = 0; k < CTA_SLOTS; k++) begin
      release_c[k]  = m_busy[k] && m_arrivals[k] > 0 && m_arrivals[k] + m_finished[k] == m_warps[k];
      last_c[k]     = 1'b0;
      n_busy[k]     = m_busy[k];
      n_warps[k]    = m_warps[k];
      n_arrivals[k] = release_c[k] ? 0 : m_arrivals[k];
      n_finished[k] = m_finished[k];
      n_retired[k]  = m_retired[k];
      if (release_c[k]) release_count++;
    end

    // Arrivals and finishes registered in the previous cycle
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (m_arrival_valid[s]) n_arrivals[m_cta[m_arrival_warp[s]]]++;
      m_arrival_valid[s] = 1'b0;
    end
    if (m_finish_valid) n_finished[m_finish_cta]++;
    m_finish_valid = 1'b0;

    // Retire
    retire_fire = ws_cta_retire_valid_x && cta_ws_retire_ready_x;
    if (retire_fire) begin
      w = int'(ws_cta_retire_x.warp);
      c = m_cta[w];
      n_state[w] = M_FREE;
      n_retired[c]++;
      if (m_retired[c] + 1 == m_warps[c]) last_c[c] = 1'b1;
      retire_count++;
      retire_log.push_back(w);
      warp_owned[w] = 1'b0;
    end
    retire_prev_valid = ws_cta_retire_valid_x;
    retire_prev_fire  = retire_fire;
    retire_prev_warp  = int'(ws_cta_retire_x.warp);

    // Drain to report
    for (int v = 0; v < NUM_WARPS; v++) begin
      if (u_dut.drain_select_x[v]) begin
        n_state[v]       = M_REPORT;
        m_finish_valid   = 1'b1;
        m_finish_cta     = m_cta[v];
        m_report_from[v] = int'(cycle) + 1;
      end
    end

    // Barrier release
    for (int v = 0; v < NUM_WARPS; v++) begin
      if (m_state[v] == M_BARRIER && release_c[m_cta[v]]) n_state[v] = M_ACTIVE;
    end

    // Arrivals
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (sch_wc_bar_valid_i[s]) begin
        w = int'(sch_wc_bar_warp_i[s]);
        if (m_state[w] != M_ACTIVE) fail($sformatf("testbench sent BAR for warp %0d", w));
        n_state[w]         = M_BARRIER;
        m_arrival_valid[s] = 1'b1;
        m_arrival_warp[s]  = w;
      end
    end

    // Finish and fault
    for (int k = 0; k < NUM_END; k++) begin
      bit valid;
      if (k < NUM_SCHED) begin
        valid  = sch_wc_fault_valid_x[k];
        record = sch_wc_fault_x[k];
      end else begin
        valid  = rs_wc_finish_valid_x[k-NUM_SCHED];
        record = rs_wc_finish_x[k-NUM_SCHED];
      end
      if (valid) begin
        w = int'(record.warp);
        if (m_state[w] != M_ACTIVE) fail($sformatf("testbench ended warp %0d", w));
        n_state[w]  = M_DRAIN;
        m_status[w] = record.status;
        m_pc[w]     = record.pc;
        if (record.status != STATUS_EXIT) m_log_expect[w] = 1'b1;
      end
    end

    // Launch taken in the previous cycle
    if (m_launch_valid) begin
      w              = int'(m_launch.warp);
      c              = int'(m_launch.cta);
      n_state[w]     = M_ACTIVE;
      m_cta[w]       = c;
      m_reg_base[w]  = int'(m_launch.reg_base);
      m_reg_count[w] = int'(m_launch.reg_count);
      if (!m_busy[c] || last_c[c]) begin
        n_busy[c]     = 1'b1;
        n_warps[c]    = int'(m_launch.cta_warps);
        n_arrivals[c] = 0;
        n_finished[c] = 0;
        n_retired[c]  = 0;
        last_c[c]     = 1'b0;
      end
    end

    // Launch taken now
    m_launch_valid = cta_ws_launch_valid_x && ws_cta_launch_ready_x;
    if (m_launch_valid) begin
      m_launch = cta_ws_launch_x;
      launch_count++;
      launch_taken = 1'b1;
    end

    // Slot idles
    for (int k = 0; k < CTA_SLOTS; k++) begin
      if (last_c[k]) begin
        n_busy[k]     = 1'b0;
        slot_owned[k] = 1'b0;
      end
    end

    m_state    = n_state;
    m_busy     = n_busy;
    m_warps    = n_warps;
    m_arrivals = n_arrivals;
    m_finished = n_finished;
    m_retired  = n_retired;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_outputs();
      model_step();
      cycle++;
      if (cycle > WATCHDOG) fail("watchdog expired");
    end
  end

  task automatic clear_events();
    sch_wc_bar_valid_i   = '0;
    sch_wc_bar_warp_i    = '0;
    sch_wc_fault_valid_x = '0;
    sch_wc_fault_x       = '0;
    rs_wc_finish_valid_x = '0;
    rs_wc_finish_x       = '0;
  endtask

  // Random CTA made of free warps
  task automatic create_cta();
    int slot;
    int count;
    int picked;
    int pool[$];

    slot = -1;
    for (int c = 0; c < CTA_SLOTS; c++) begin
      if (!m_busy[c] && !slot_owned[c] && slot < 0 && ($urandom % 3) != 0) slot = c;
    end
    if (slot < 0) return;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (m_state[w] == M_FREE && !warp_owned[w]) pool.push_back(w);
    end
    count = 1 + int'($urandom % 8);
    if (pool.size() < count) return;
    pool.shuffle();
    slot_owned[slot] = 1'b1;
    for (int k = 0; k < count; k++) begin
      launch_t record;
      picked             = pool[k];
      warp_owned[picked] = 1'b1;
      bars_left[picked]  = int'($urandom % 4);
      record.warp        = warp_t'(picked);
      record.cta         = cta_t'(slot);
      record.cta_warps   = warp_t'(count);
      record.pc          = pc_t'($urandom);
      // Legal launches only: a nonempty mask and at least one register
      record.mask        = mask_t'($urandom) | mask_t'(1);
      record.reg_base    = row_t'($urandom);
      record.reg_count   = reg_count_t'($urandom % 256 + 1);
      launch_queue.push_back(record);
    end
  endtask

  task automatic drive_random();
    bit used[NUM_WARPS];

    clear_events();
    for (int w = 0; w < NUM_WARPS; w++) used[w] = 1'b0;

    // Launch port, the next launch sometimes right behind a taken one
    if (cta_ws_launch_valid_x && launch_taken) begin
      cta_ws_launch_valid_x = 1'b0;
    end
    if (!cta_ws_launch_valid_x && launch_queue.size() > 0 &&
        (($urandom % 4) == 0 || (launch_taken && ($urandom % 2) == 0))) begin
      cta_ws_launch_x       = launch_queue.pop_front();
      cta_ws_launch_valid_x = 1'b1;
    end
    launch_taken = 1'b0;
    if (creating && launch_queue.size() < 6 && ($urandom % 8) == 0) create_cta();

    // Scheduler and stack events
    for (int s = 0; s < NUM_SCHED; s++) begin
      int pool[$];
      for (int w = s; w < NUM_WARPS; w += NUM_SCHED) begin
        if (m_state[w] == M_ACTIVE) pool.push_back(w);
      end
      pool.shuffle();
      foreach (pool[k]) begin
        int w;
        w = pool[k];
        if (used[w]) continue;
        if (bars_left[w] > 0 && !sch_wc_bar_valid_i[s] && ($urandom % 6) == 0) begin
          sch_wc_bar_valid_i[s] = 1'b1;
          sch_wc_bar_warp_i[s]  = warp_t'(w);
          bars_left[w]--;
          used[w] = 1'b1;
        end else if ((bars_left[w] == 0 || ($urandom % 40) == 0) && ($urandom % 8) == 0) begin
          if (($urandom % 5) == 0) begin
            if (!sch_wc_fault_valid_x[s]) begin
              sch_wc_fault_valid_x[s] = 1'b1;
              sch_wc_fault_x[s].warp = warp_t'(w);
              sch_wc_fault_x[s].status = ($urandom % 2) != 0 ? STATUS_REG_RANGE : STATUS_BAD_OPCODE;
              sch_wc_fault_x[s].pc = pc_t'($urandom);
              used[w] = 1'b1;
            end
          end else if (!rs_wc_finish_valid_x[s]) begin
            rs_wc_finish_valid_x[s]  = 1'b1;
            rs_wc_finish_x[s].warp   = warp_t'(w);
            rs_wc_finish_x[s].status = ($urandom % 6) == 0 ? STATUS_STACK_OVERFLOW : STATUS_EXIT;
            rs_wc_finish_x[s].pc     = pc_t'($urandom);
            used[w]                  = 1'b1;
          end
        end
      end
    end

    // Drain conditions
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (m_state[w] == M_DRAIN) begin
        oc_wc_cu_held_x[w]    = cycle < drain_until[w][0] && ($urandom % 4) != 0;
        sb_wc_pending_x[w]    = cycle < drain_until[w][1] && ($urandom % 4) != 0;
        ib_wc_fetch_busy_x[w] = cycle < drain_until[w][2] && ($urandom % 4) != 0;
      end else begin
        for (int k = 0; k < 3; k++) drain_until[w][k] = cycle + $urandom % 16;
        oc_wc_cu_held_x[w]    = ($urandom % 3) == 0;
        sb_wc_pending_x[w]    = ($urandom % 3) == 0;
        ib_wc_fetch_busy_x[w] = ($urandom % 3) == 0;
      end
    end

    // Retire port
    cta_ws_retire_ready_x = ($urandom % 100) < retire_ready_pct;
  endtask

  always @(negedge clk) begin
    if (random_mode) drive_random();
  end

  // ==========================================================================
  // Directed helpers
  // ==========================================================================

  task automatic step(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      clear_events();
    end
  endtask

  task automatic launch(input int warp, input int cta, input int cta_warps);
    cta_ws_launch_x.warp      = warp_t'(warp);
    cta_ws_launch_x.cta       = cta_t'(cta);
    cta_ws_launch_x.cta_warps = warp_t'(cta_warps);
    cta_ws_launch_x.pc        = pc_t'(32'h100 * warp);
    cta_ws_launch_x.mask      = '1;
    cta_ws_launch_x.reg_base  = row_t'(8 * warp);
    cta_ws_launch_x.reg_count = reg_count_t'(40);
    cta_ws_launch_valid_x     = 1'b1;
    forever begin
      #1;
      if (ws_cta_launch_ready_x) break;
      step();
    end
    step();
    cta_ws_launch_valid_x = 1'b0;
    step();
  endtask

  task automatic bar(input int warp);
    sch_wc_bar_valid_i[warp%NUM_SCHED] = 1'b1;
    sch_wc_bar_warp_i[warp%NUM_SCHED]  = warp_t'(warp);
    step();
  endtask

  task automatic finish(input int warp, input status_e status, input int pc);
    rs_wc_finish_valid_x[warp%NUM_SCHED]  = 1'b1;
    rs_wc_finish_x[warp%NUM_SCHED].warp   = warp_t'(warp);
    rs_wc_finish_x[warp%NUM_SCHED].status = status;
    rs_wc_finish_x[warp%NUM_SCHED].pc     = pc_t'(pc);
    step();
  endtask

  task automatic fault(input int warp, input status_e status, input int pc);
    sch_wc_fault_valid_x[warp%NUM_SCHED]  = 1'b1;
    sch_wc_fault_x[warp%NUM_SCHED].warp   = warp_t'(warp);
    sch_wc_fault_x[warp%NUM_SCHED].status = status;
    sch_wc_fault_x[warp%NUM_SCHED].pc     = pc_t'(pc);
    step();
  endtask

  task automatic expect_state(input int warp, input model_state_e state, input string what);
    if (m_state[warp] != state) begin
      fail($sformatf(
           "%s: warp %0d is %s, expected %s", what, warp, m_state[warp].name(), state.name()));
    end
  endtask

  task automatic wait_free(input int warp);
    int limit;
    limit = 0;
    while (m_state[warp] != M_FREE) begin
      step();
      if (++limit > 200) fail($sformatf("warp %0d did not retire", warp));
    end
  endtask

  task automatic wait_state(input int warp, input model_state_e state);
    int limit;
    limit = 0;
    while (m_state[warp] != state) begin
      step();
      if (++limit > 200) fail($sformatf("warp %0d did not reach %s", warp, state.name()));
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  task automatic test_launch();
    $display("directed: launch");
    cta_ws_retire_ready_x = 1'b1;
    launch(5, 2, 1);
    expect_state(5, M_ACTIVE, "launch");
    if (!wc_active_x[5] || !wc_fetch_enable_x[5] || wc_reg_base_x[5] != row_t'(40) ||
        wc_reg_count_x[5] != reg_count_t'(40)) begin
      fail("launch: table outputs");
    end
    finish(5, STATUS_EXIT, 32'h123);
    expect_state(5, M_DRAIN, "launch");
    wait_free(5);
    if (retire_log[$] != 5) fail("launch: retire record");
  endtask

  task automatic test_barrier_exited();
    $display("directed: barrier with exited warps");
    cta_ws_retire_ready_x = 1'b0;
    launch(8, 3, 4);
    launch(9, 3, 4);
    launch(10, 3, 4);
    launch(11, 3, 4);
    oc_wc_cu_held_x[8] = 1'b1;
    finish(8, STATUS_EXIT, 32'h40);
    finish(9, STATUS_EXIT, 32'h41);
    bar(10);
    bar(11);
    expect_state(10, M_BARRIER, "barrier exited");
    step(4);
    expect_state(10, M_BARRIER, "barrier exited, warp 8 still holds a unit");
    expect_state(8, M_DRAIN, "barrier exited");
    oc_wc_cu_held_x[8] = 1'b0;
    wait_state(10, M_ACTIVE);
    expect_state(11, M_ACTIVE, "barrier exited");
    expect_state(8, M_REPORT, "barrier exited");
    expect_state(9, M_REPORT, "barrier exited");
    finish(10, STATUS_EXIT, 32'h42);
    finish(11, STATUS_EXIT, 32'h43);
    cta_ws_retire_ready_x = 1'b1;
    for (int w = 8; w < 12; w++) wait_free(w);
  endtask

  task automatic test_late_launch();
    $display("directed: barrier with late launch");
    launch(12, 4, 3);
    launch(13, 4, 3);
    bar(12);
    bar(13);
    step(20);
    expect_state(12, M_BARRIER, "late launch");
    expect_state(13, M_BARRIER, "late launch");
    launch(14, 4, 3);
    step(5);
    expect_state(12, M_BARRIER, "late launch, third warp not arrived");
    bar(14);
    step(2);
    for (int w = 12; w < 15; w++) expect_state(w, M_ACTIVE, "late launch release");
    for (int w = 12; w < 15; w++) finish(w, STATUS_EXIT, 32'h50 + w);
    for (int w = 12; w < 15; w++) wait_free(w);
  endtask

  task automatic test_fault_at_barrier();
    int logs;
    $display("directed: fault while another warp waits at the barrier");
    logs = fault_log_count;
    launch(20, 5, 2);
    launch(21, 5, 2);
    bar(20);
    fault(21, STATUS_REG_RANGE, 32'h123);
    expect_state(21, M_DRAIN, "fault at barrier");
    expect_state(20, M_BARRIER, "fault at barrier");
    wait_state(20, M_ACTIVE);
    if (fault_log_count != logs + 1) fail("fault at barrier: fault log missing");
    finish(20, STATUS_EXIT, 32'h200);
    wait_free(20);
    wait_free(21);
  endtask

  task automatic test_held_unit();
    $display("directed: exited warp still holding a collector unit");
    launch(30, 6, 2);
    launch(31, 6, 2);
    bar(30);
    oc_wc_cu_held_x[31] = 1'b1;
    finish(31, STATUS_EXIT, 32'h310);
    for (int k = 0; k < 30; k++) begin
      step();
      expect_state(30, M_BARRIER, "held unit, barrier must not release");
      expect_state(31, M_DRAIN, "held unit");
    end
    sb_wc_pending_x[31] = 1'b1;
    oc_wc_cu_held_x[31] = 1'b0;
    step(10);
    expect_state(30, M_BARRIER, "pending write, barrier must not release");
    ib_wc_fetch_busy_x[31] = 1'b1;
    sb_wc_pending_x[31]    = 1'b0;
    step(10);
    expect_state(30, M_BARRIER, "fetch in flight, barrier must not release");
    ib_wc_fetch_busy_x[31] = 1'b0;
    wait_free(31);
    expect_state(30, M_ACTIVE, "held unit released");
    finish(30, STATUS_EXIT, 32'h300);
    wait_free(30);
  endtask

  task automatic test_retire_order();
    int order [4] = '{40, 3, 17, 33};
    int start;
    $display("directed: retire order and relaunch");
    cta_ws_retire_ready_x = 1'b0;
    launch(40, 7, 4);
    launch(3, 7, 4);
    launch(17, 7, 4);
    launch(33, 7, 4);
    oc_wc_cu_held_x[3]  = 1'b1;
    oc_wc_cu_held_x[17] = 1'b1;
    oc_wc_cu_held_x[33] = 1'b1;
    oc_wc_cu_held_x[40] = 1'b1;
    finish(40, STATUS_EXIT, 32'h1);
    fault(17, STATUS_BAD_OPCODE, 32'h2);
    finish(33, STATUS_STACK_OVERFLOW, 32'h3);
    finish(3, STATUS_EXIT, 32'h4);
    step(3);

    // Highest warp reports first and is offered, the rest go lowest first
    oc_wc_cu_held_x[40] = 1'b0;
    step(3);
    oc_wc_cu_held_x[33] = 1'b0;
    step(2);
    oc_wc_cu_held_x[17] = 1'b0;
    step(2);
    oc_wc_cu_held_x[3] = 1'b0;
    step(3);
    foreach (order[k]) expect_state(order[k], M_REPORT, "retire order");
    if (!ws_cta_retire_valid_x || ws_cta_retire_x.warp != warp_t'(40)) begin
      fail("retire order: first offer is not warp 40");
    end

    // Relaunch of warp 17 waits for its retire
    cta_ws_launch_x.warp      = warp_t'(17);
    cta_ws_launch_x.cta       = cta_t'(8);
    cta_ws_launch_x.cta_warps = warp_t'(1);
    cta_ws_launch_x.pc        = pc_t'(32'h1700);
    cta_ws_launch_x.mask      = '1;
    cta_ws_launch_x.reg_base  = row_t'(9);
    cta_ws_launch_x.reg_count = reg_count_t'(16);
    cta_ws_launch_valid_x     = 1'b1;
    step(5);
    #1;
    if (ws_cta_launch_ready_x) fail("relaunch: ready while the warp is in REPORT");
    start = retire_log.size();
    cta_ws_retire_ready_x = 1'b1;
    while (!ws_cta_launch_ready_x) begin
      step();
      #1;
    end
    step();
    cta_ws_launch_valid_x = 1'b0;
    step(4);
    if (retire_log.size() != start + 4) fail("retire order: count");
    foreach (order[k]) begin
      if (retire_log[start+k] != order[k]) begin
        fail($sformatf("retire order: got warp %0d at %0d", retire_log[start+k], k));
      end
    end
    expect_state(17, M_ACTIVE, "relaunch");

    // Reuse of CTA slot 7 with a new warp count
    launch(40, 7, 1);
    bar(40);
    step(2);
    expect_state(40, M_ACTIVE, "slot reuse, one-warp barrier");
    finish(40, STATUS_EXIT, 32'h5);
    finish(17, STATUS_EXIT, 32'h6);
    wait_free(40);
    wait_free(17);
  endtask

  task automatic test_launch_at_last_retire();
    $display("directed: launch in the cycle of the last retire");
    cta_ws_retire_ready_x = 1'b0;
    launch(2, 9, 1);
    finish(2, STATUS_EXIT, 32'h7);
    wait_state(2, M_REPORT);
    while (!ws_cta_retire_valid_x) step();
    cta_ws_retire_ready_x     = 1'b1;
    cta_ws_launch_x.warp      = warp_t'(6);
    cta_ws_launch_x.cta       = cta_t'(9);
    cta_ws_launch_x.cta_warps = warp_t'(2);
    cta_ws_launch_x.pc        = '0;
    cta_ws_launch_x.mask      = '1;
    cta_ws_launch_x.reg_base  = '0;
    cta_ws_launch_x.reg_count = reg_count_t'(8);
    cta_ws_launch_valid_x     = 1'b1;
    step();
    cta_ws_launch_valid_x = 1'b0;
    step();
    #1;
    if (!m_busy[9] || m_warps[9] != 2) fail("launch at last retire: slot not reopened");
    launch(7, 9, 2);
    bar(6);
    bar(7);
    step(2);
    expect_state(6, M_ACTIVE, "launch at last retire, release");
    finish(6, STATUS_EXIT, 32'h8);
    finish(7, STATUS_EXIT, 32'h9);
    wait_free(6);
    wait_free(7);
  endtask

  // Present a launch record without waiting for it to be taken
  task automatic present_launch(input int warp, input int cta, input int cta_warps);
    cta_ws_launch_x.warp      = warp_t'(warp);
    cta_ws_launch_x.cta       = cta_t'(cta);
    cta_ws_launch_x.cta_warps = warp_t'(cta_warps);
    cta_ws_launch_x.pc        = pc_t'(32'h40 * warp + 4);
    cta_ws_launch_x.mask      = mask_t'(32'h1 << (warp % NUM_LANES));
    cta_ws_launch_x.reg_base  = row_t'(3 * warp);
    cta_ws_launch_x.reg_count = reg_count_t'(warp + 1);
    cta_ws_launch_valid_x     = 1'b1;
  endtask

  task automatic expect_ready(input bit ready, input string what);
    #1;
    if (ws_cta_launch_ready_x != ready) begin
      fail($sformatf("%s: launch ready %0b, expected %0b", what, ws_cta_launch_ready_x, ready));
    end
  endtask

  task automatic test_launch_back_to_back();
    $display("directed: launches in consecutive cycles");
    cta_ws_retire_ready_x = 1'b1;

    // Different warps in consecutive cycles
    present_launch(34, 10, 2);
    expect_ready(1'b1, "first launch");
    step();
    present_launch(35, 10, 2);
    expect_ready(1'b1, "second warp while the first launch is pending");
    if (!wc_launch_valid_x || wc_launch_x.warp != warp_t'(34)) begin
      fail("first launch not passed on in the cycle after it was taken");
    end
    expect_state(34, M_FREE, "first launch not yet applied");
    step();

    // The same warp again while its launch is pending, then while ACTIVE.
    // The request is held, as the handshake requires, until the warp retires.
    present_launch(35, 11, 1);
    expect_ready(1'b0, "same warp while its launch is pending");
    if (!wc_launch_valid_x || wc_launch_x.warp != warp_t'(35)) begin
      fail("second launch not passed on in the cycle after it was taken");
    end
    expect_state(34, M_ACTIVE, "first launch applied");
    step();
    expect_ready(1'b0, "same warp once ACTIVE");
    if (wc_launch_valid_x) fail("a refused launch was passed on");
    expect_state(35, M_ACTIVE, "second launch applied");
    step();
    if (!m_busy[10] || m_warps[10] != 2 || u_dut.cta_warps_q[10] != warp_t'(2)) begin
      fail("back-to-back launches did not open one CTA of two warps");
    end
    if (wc_reg_base_x[35] != row_t'(105) || wc_reg_count_x[35] != reg_count_t'(36)) begin
      fail("second launch table fields");
    end

    // The held launch is taken once the warp has retired
    bar(34);
    bar(35);
    wait_state(34, M_ACTIVE);
    finish(34, STATUS_EXIT, 32'h34);
    finish(35, STATUS_EXIT, 32'h35);
    wait_free(35);
    expect_ready(1'b1, "held launch once the warp is free");
    step();
    cta_ws_launch_valid_x = 1'b0;
    step();
    expect_state(35, M_ACTIVE, "held launch applied");
    if (m_cta[35] != 11 || !m_busy[11]) fail("held launch opened the wrong CTA");
    finish(35, STATUS_EXIT, 32'h36);
    wait_free(34);
    wait_free(35);
  endtask

  task automatic test_release_arrival_finish();
    int releases;
    $display("directed: barrier completed by an arrival and a finish together");
    cta_ws_retire_ready_x = 1'b1;
    launch(37, 12, 3);
    launch(38, 12, 3);
    launch(39, 12, 3);
    launch(41, 13, 2);
    launch(42, 13, 2);
    bar(37);
    step(3);

    // Arrival of 38 and finish of 39 in one cycle complete slot 12, while
    // slot 13 sees an arrival and a finish in the same cycle too
    releases                            = release_count;
    sch_wc_bar_valid_i[38%NUM_SCHED]    = 1'b1;
    sch_wc_bar_warp_i[38%NUM_SCHED]     = warp_t'(38);
    rs_wc_finish_valid_x[39%NUM_SCHED]  = 1'b1;
    rs_wc_finish_x[39%NUM_SCHED].warp   = warp_t'(39);
    rs_wc_finish_x[39%NUM_SCHED].status = STATUS_EXIT;
    rs_wc_finish_x[39%NUM_SCHED].pc     = pc_t'(32'h39);
    sch_wc_fault_valid_x[42%NUM_SCHED]  = 1'b1;
    sch_wc_fault_x[42%NUM_SCHED].warp   = warp_t'(42);
    sch_wc_fault_x[42%NUM_SCHED].status = STATUS_REG_RANGE;
    sch_wc_fault_x[42%NUM_SCHED].pc     = pc_t'(32'h42);
    if (41 % NUM_SCHED != 38 % NUM_SCHED) begin
      sch_wc_bar_valid_i[41%NUM_SCHED] = 1'b1;
      sch_wc_bar_warp_i[41%NUM_SCHED]  = warp_t'(41);
    end
    step();
    if (41 % NUM_SCHED == 38 % NUM_SCHED) bar(41);
    wait_state(38, M_ACTIVE);
    expect_state(37, M_ACTIVE, "arrival and finish, first warp");
    wait_state(41, M_ACTIVE);
    if (release_count < releases + 2) fail("arrival and finish: a barrier was not released");

    // Arrival and finish counts landing in one cycle
    launch(43, 14, 3);
    launch(44, 14, 3);
    launch(45, 14, 3);
    bar(43);
    step(2);
    finish(45, STATUS_EXIT, 32'h45);
    bar(44);
    for (int k = 0; k < 4 && u_dut.cta_arrivals_q[14] != warp_t'(2); k++) step();
    if (u_dut.cta_finished_q[14] != warp_t'(1)) fail("arrival and finish counts not in one cycle");
    wait_state(43, M_ACTIVE);
    expect_state(44, M_ACTIVE, "counts in one cycle");

    // The next barrier counts the finished warps again
    bar(37);
    bar(38);
    wait_state(37, M_ACTIVE);
    expect_state(38, M_ACTIVE, "second barrier of slot 12");
    for (int w = 37; w < 46; w++) begin
      if (w != 39 && w != 40 && w != 42 && w != 45) finish(w, STATUS_EXIT, 32'h100 + w);
    end
    for (int w = 37; w < 46; w++) begin
      if (w != 40) wait_free(w);
    end
  endtask

  task automatic test_retire_with_pending_launch();
    $display("directed: retire while a launch is pending");
    cta_ws_retire_ready_x = 1'b0;
    launch(46, 15, 1);
    finish(46, STATUS_EXIT, 32'h46);
    while (!(ws_cta_retire_valid_x && ws_cta_retire_x.warp == warp_t'(46))) step();

    // Launch into slot 15 taken one cycle before its last retire, so the
    // launch is applied in the retire cycle and opens a new CTA
    present_launch(47, 15, 2);
    expect_ready(1'b1, "launch before the last retire");
    step();
    cta_ws_launch_valid_x = 1'b0;
    cta_ws_retire_ready_x = 1'b1;
    if (!wc_launch_valid_x) fail("pending launch not passed on");
    step();
    cta_ws_retire_ready_x = 1'b0;
    expect_state(46, M_FREE, "retire with a pending launch");
    expect_state(47, M_ACTIVE, "retire with a pending launch");
    if (!m_busy[15] || m_warps[15] != 2 || u_dut.cta_warps_q[15] != warp_t'(2) ||
        u_dut.cta_retired_q[15] != '0) begin
      fail("launch applied with the last retire did not open a new CTA");
    end

    // The retired warp is launched again in the next cycle
    present_launch(46, 15, 2);
    expect_ready(1'b1, "relaunch right after the retire");
    step();
    cta_ws_launch_valid_x = 1'b0;
    step();
    expect_state(46, M_ACTIVE, "relaunch right after the retire");

    // Retire of another CTA while a launch is pending
    launch(0, 1, 1);
    finish(0, STATUS_EXIT, 32'h0);
    while (!(ws_cta_retire_valid_x && ws_cta_retire_x.warp == warp_t'(0))) step();
    present_launch(1, 1, 1);
    step();
    cta_ws_launch_valid_x = 1'b0;
    cta_ws_retire_ready_x = 1'b1;
    step();
    expect_state(0, M_FREE, "unrelated retire");
    expect_state(1, M_ACTIVE, "unrelated retire");
    finish(1, STATUS_EXIT, 32'h1);

    // The new CTA of slot 15 waits for both warps at its barrier
    bar(47);
    step(4);
    expect_state(47, M_BARRIER, "new CTA waits for its second warp");
    bar(46);
    wait_state(47, M_ACTIVE);
    finish(46, STATUS_EXIT, 32'h146);
    finish(47, STATUS_EXIT, 32'h147);
    wait_free(46);
    wait_free(47);
    wait_free(1);
  endtask

  task automatic test_reset_pending_launch();
    int live;
    $display("directed: reset with a registered launch pending");
    launch(24, 11, 2);
    bar(24);
    present_launch(25, 11, 2);
    expect_ready(1'b1, "launch before reset");
    step();
    if (!wc_launch_valid_x) fail("launch before reset not registered");

    // Everything live is dropped by the reset, the pending launch included
    live = 0;
    for (int w = 0; w < NUM_WARPS; w++) live += int'(m_state[w] != M_FREE);
    live += int'(m_launch_valid);
    rst_n                 = 1'b0;
    cta_ws_launch_valid_x = 1'b0;
    cta_ws_retire_ready_x = 1'b0;
    #1;
    if (wc_launch_valid_x || ws_cta_launch_ready_x || ws_cta_retire_valid_x) begin
      fail("launch or retire active in reset");
    end
    model_reset();
    launch_count -= live;
    step(3);
    present_launch(25, 11, 2);
    rst_n = 1'b1;
    expect_ready(1'b1, "first cycle after reset");
    if (wc_launch_valid_x || wc_active_x != '0 || wc_fetch_enable_x != '0) begin
      fail("state left over from before the reset");
    end
    step();
    cta_ws_launch_valid_x = 1'b0;
    step();
    expect_state(25, M_ACTIVE, "launch in the first cycle after reset");
    expect_state(24, M_FREE, "warp live before the reset");
    if (!m_busy[11] || u_dut.cta_arrivals_q[11] != '0) fail("slot 11 after reset");
    launch(24, 11, 2);
    bar(25);
    bar(24);
    wait_state(25, M_ACTIVE);
    finish(24, STATUS_EXIT, 32'h24);
    finish(25, STATUS_EXIT, 32'h25);
    cta_ws_retire_ready_x = 1'b1;
    wait_free(24);
    wait_free(25);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  task automatic run_random(input int unsigned seed);
    int limit;
    void'($urandom(seed));
    $display("random: seed %0d", seed);
    for (int w = 0; w < NUM_WARPS; w++) warp_owned[w] = m_state[w] != M_FREE;
    for (int c = 0; c < CTA_SLOTS; c++) slot_owned[c] = m_busy[c];
    retire_ready_pct = 40 + int'($urandom % 60);
    creating    = 1'b1;
    random_mode = 1'b1;
    repeat (RANDOM_CYCLES) begin
      @(negedge clk);
      if (($urandom % 2000) == 0) retire_ready_pct = int'($urandom % 100);
    end

    // Drain every warp
    creating         = 1'b0;
    retire_ready_pct = 100;
    limit            = 0;
    forever begin
      bit idle;
      @(negedge clk);
      idle = launch_queue.size() == 0 && !cta_ws_launch_valid_x;
      for (int w = 0; w < NUM_WARPS; w++) idle &= m_state[w] == M_FREE;
      if (idle) break;
      if (++limit > 20000) fail("random: warps did not drain");
    end
    random_mode = 1'b0;
    step();
    oc_wc_cu_held_x    = '0;
    sb_wc_pending_x    = '0;
    ib_wc_fetch_busy_x = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (m_log_expect[w]) fail($sformatf("fault of warp %0d never logged", w));
    end
    for (int c = 0; c < CTA_SLOTS; c++) begin
      if (m_busy[c]) fail($sformatf("CTA slot %0d still busy after drain", c));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    cycle                 = 0;
    random_mode           = 1'b0;
    creating              = 1'b0;
    launch_taken          = 1'b0;
    retire_count          = 0;
    fault_log_count       = 0;
    release_count         = 0;
    launch_count          = 0;
    cta_ws_launch_valid_x = 1'b0;
    cta_ws_launch_x       = '0;
    cta_ws_retire_ready_x = 1'b0;
    oc_wc_cu_held_x       = '0;
    sb_wc_pending_x       = '0;
    ib_wc_fetch_busy_x    = '0;
    for (int w = 0; w < NUM_WARPS; w++) warp_owned[w] = 1'b0;
    for (int c = 0; c < CTA_SLOTS; c++) slot_owned[c] = 1'b0;
    clear_events();
    model_reset();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_launch();
    test_barrier_exited();
    test_late_launch();
    test_fault_at_barrier();
    test_held_unit();
    test_retire_order();
    test_launch_at_last_retire();
    test_launch_back_to_back();
    test_release_arrival_finish();
    test_retire_with_pending_launch();
    test_reset_pending_launch();

    run_random(1);
    run_random(7);
    run_random(12345);

    $display("launches %0d retires %0d fault logs %0d barrier releases %0d cycles %0d",
             launch_count, retire_count, fault_log_count, release_count, cycle);
    if (launch_count != retire_count) fail("launch and retire counts differ");
    $display("TEST PASSED");
    $finish;
  end

endmodule
