// ============================================================================
// tb_l1_resp.sv : L1 response unit testbench
// ============================================================================

module tb_l1_resp
  import yws_l1_pkg::*;
#(
    parameter int SEED = 3
);

  localparam int TAGS = 1 << TAG_W;
  localparam int REPLAY_DELAY_MAX = 60;
  localparam longint WATCHDOG = 20000;

  // ==========================================================================
  // Records
  // ==========================================================================

  // One access of a request: lanes read now, rejected, or left to a replay
  typedef struct {
    lane_mask_t data;
    lane_mask_t reject;
    lane_mask_t miss;
  } access_t;

  typedef struct {
    int         id;
    warp_t      warp;
    tag_t       tag;
    dst_t       dst;
    bit         load;
    lane_mask_t zero;
    access_t    accesses[$];
  } request_t;

  // Outstanding request as the model sees it
  typedef struct {
    warp_t      warp;
    tag_t       tag;
    dst_t       dst;
    bit         load;
    lane_mask_t reject;
    lane_mask_t expected;
    lane_mask_t known;
    lane_mask_t written;
    lane_mask_t replayed;
    word_t      data[NUM_LANES];
    bit         last_sent;
    longint     last_cycle;
    bit         accepted;
  } track_t;

  typedef struct {
    int         id;
    lane_mask_t lanes;
    longint     ready;
  } replay_t;

  // Access in flight from C to D2
  typedef struct {
    bit         valid;
    bit         replay;
    int         id;
    bit         first;
    bit         last;
    lane_mask_t data;
    lane_mask_t reject;
    lane_mask_t zero;
  } stage_t;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic       clk;
  logic       rst_n;
  logic       resp_co_record_ok_c;
  logic       co_resp_record_take_c;
  logic       resp_co_accept_ok_c;
  logic       co_resp_accept_take_c;
  l1_wcmd_t   tag_resp_cmd_t2;
  lane_data_t data_resp_lanes_d2;
  logic       l1_ws_accept_valid_a;
  logic       ws_l1_accept_ready_a;
  l1_accept_t l1_ws_accept_a;
  logic       l1_ws_wb_valid_w;
  logic       ws_l1_wb_ready_w;
  l1_wb_t     l1_ws_wb_w;

  yws_l1_resp u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .resp_co_record_ok_c  (resp_co_record_ok_c),
      .co_resp_record_take_c(co_resp_record_take_c),
      .resp_co_accept_ok_c  (resp_co_accept_ok_c),
      .co_resp_accept_take_c(co_resp_accept_take_c),
      .tag_resp_cmd_t2      (tag_resp_cmd_t2),
      .data_resp_lanes_d2   (data_resp_lanes_d2),
      .l1_ws_accept_valid_a (l1_ws_accept_valid_a),
      .ws_l1_accept_ready_a (ws_l1_accept_ready_a),
      .l1_ws_accept_a       (l1_ws_accept_a),
      .l1_ws_wb_valid_w     (l1_ws_wb_valid_w),
      .ws_l1_wb_ready_w     (ws_l1_wb_ready_w),
      .l1_ws_wb_w           (l1_ws_wb_w)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Model state
  // ==========================================================================

  track_t   track                [int];
  int       slot_id              [NUM_WARPS] [TAGS];
  request_t request_queue        [        $];
  int       accept_order         [        $];
  replay_t  replays              [        $];
  stage_t   stage_c;
  stage_t   stage_t1;
  stage_t   stage_t2;
  stage_t   stage_d1;
  int       next_id;
  int       access_index;
  longint   cycle;
  longint   last_progress;

  // Knobs
  int       request_percent;
  int       load_percent;
  int       bubble_percent;
  int       max_accesses;
  int       miss_percent;
  int       reject_percent;
  int       zero_percent;
  int       accept_ready_percent;
  int       wb_ready_percent;
  int       stall_percent;
  int       stall_max;
  bit       accept_hold;
  bit       wb_hold;
  bit       generate_enable;
  bit       full_mask;
  int       accept_stall_left;
  int       wb_stall_left;

  // Counts
  int       accepts_seen;
  int       wb_seen;
  int       lanes_seen;
  int       replays_sent;
  int       mixed_writebacks;
  int       first_take_blocked;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic lane_mask_t random_mask(int percent);
    lane_mask_t mask;
    mask = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if ($urandom_range(99) < percent) mask[lane] = 1'b1;
    end
    return mask;
  endfunction

  function automatic void clear_model();
    track.delete();
    request_queue.delete();
    accept_order.delete();
    replays.delete();
    foreach (slot_id[w, t]) slot_id[w][t] = -1;
    stage_c      = '{default: 0};
    stage_t1     = '{default: 0};
    stage_t2     = '{default: 0};
    stage_d1     = '{default: 0};
    access_index = 0;
  endfunction

  function automatic bit model_idle();
    return track.size() == 0 && request_queue.size() == 0 && replays.size() == 0
        && !stage_c.valid && !stage_t1.valid && !stage_t2.valid && !stage_d1.valid;
  endfunction

  // A request with lanes split over accesses. A load lane is read now,
  // rejected, or read later by a replay. Lanes in error write back zero.
  function automatic bit new_request(bit load, int accesses, int miss_chance, int reject_chance,
                                     int zero_chance, output request_t request);
    int         warp;
    int         tag;
    lane_mask_t mask;
    lane_mask_t zero;
    int         tries;

    tries = 0;
    do begin
      warp = $urandom_range(NUM_WARPS - 1);
      tag  = $urandom_range(TAGS - 1);
      tries++;
      if (tries > 200) return 1'b0;
    end while (slot_id[warp][tag] != -1);

    request.id   = next_id++;
    request.warp = warp_t'(warp);
    request.tag  = tag_t'(tag);
    request.dst  = dst_t'($urandom);
    request.load = load;
    request.accesses.delete();

    mask = (full_mask || $urandom_range(3) == 0) ? '1 : random_mask($urandom_range(100));
    zero = load ? (random_mask(zero_chance) & mask) : '0;
    mask &= ~zero;
    request.zero = zero;

    for (int a = 0; a < accesses; a++) request.accesses.push_back('{default: '0});
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (mask[lane]) begin
        int a;
        int kind;
        a    = $urandom_range(accesses - 1);
        kind = $urandom_range(99);
        if (kind < reject_chance) begin
          request.accesses[a].reject[lane] = 1'b1;
        end else if (load && kind < reject_chance + miss_chance) begin
          request.accesses[a].miss[lane] = 1'b1;
        end else if (load) begin
          request.accesses[a].data[lane] = 1'b1;
        end
      end
    end

    slot_id[warp][tag] = request.id;
    track[request.id] = '{
        warp: request.warp,
        tag: request.tag,
        dst: request.dst,
        load: load,
        reject: '0,
        expected: zero,
        known: '0,
        written: '0,
        replayed: '0,
        data: '{default: '0},
        last_sent: 1'b0,
        last_cycle: 0,
        accepted: 1'b0
    };
    foreach (request.accesses[a]) begin
      track[request.id].reject |= request.accesses[a].reject;
      track[request.id].expected |= request.accesses[a].data | request.accesses[a].miss;
    end
    accept_order.push_back(request.id);
    return 1'b1;
  endfunction

  function automatic void queue_request(bit load, int accesses);
    request_t request;
    if (new_request(load, accesses, miss_percent, reject_percent, zero_percent, request)) begin
      request_queue.push_back(request);
    end
  endfunction

  function automatic void retire(int id);
    slot_id[track[id].warp][track[id].tag] = -1;
    track.delete(id);
    last_progress = cycle;
  endfunction

  function automatic void retire_if_done(int id);
    if (track[id].accepted && (track[id].written == track[id].expected)) retire(id);
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================

  // A reset that is low from time zero has no falling edge, so the flops
  // take it at the first clock edge. Outputs are checked from the second.
  int reset_edges;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reset_edges++;
      if (reset_edges > 1 && (l1_ws_accept_valid_a || l1_ws_wb_valid_w)) begin
        $fatal(1, "valid output high in reset");
      end
    end else begin
      reset_edges = 0;
      // Accept port, in request order with the union of the rejects
      if (l1_ws_accept_valid_a && ws_l1_accept_ready_a) begin
        int id;
        if (accept_order.size() == 0) $fatal(1, "accept with no request outstanding");
        id = accept_order.pop_front();
        if (!track[id].last_sent || track[id].last_cycle >= cycle) begin
          $fatal(1, "request %0d accepted before its last access reached D1", id);
        end
        if (l1_ws_accept_a.warp != track[id].warp || l1_ws_accept_a.tag != track[id].tag) begin
          $fatal(1, "accept warp %0d tag %0d, expected warp %0d tag %0d", l1_ws_accept_a.warp,
                 l1_ws_accept_a.tag, track[id].warp, track[id].tag);
        end
        if (l1_ws_accept_a.reject != track[id].reject) begin
          $fatal(1, "request %0d reject mask %h, expected %h", id, l1_ws_accept_a.reject,
                 track[id].reject);
        end
        track[id].accepted = 1'b1;
        accepts_seen++;
        last_progress = cycle;
        retire_if_done(id);
      end

      // Writeback port, every expected lane once, after the accept
      if (l1_ws_wb_valid_w && ws_l1_wb_ready_w) begin
        int         id;
        lane_mask_t lanes;
        if (int'(l1_ws_wb_w.warp) >= NUM_WARPS) begin
          $fatal(1, "writeback for warp %0d", l1_ws_wb_w.warp);
        end
        id = slot_id[l1_ws_wb_w.warp][l1_ws_wb_w.tag];
        if (id < 0) begin
          $fatal(1, "writeback for warp %0d tag %0d with no request", l1_ws_wb_w.warp,
                 l1_ws_wb_w.tag);
        end
        lanes = l1_ws_wb_w.mask;
        if (!track[id].accepted) $fatal(1, "request %0d written back before its accept", id);
        if (!track[id].load) $fatal(1, "request %0d is not a load", id);
        if (l1_ws_wb_w.dst != track[id].dst) begin
          $fatal(1, "request %0d dst %0d, expected %0d", id, l1_ws_wb_w.dst, track[id].dst);
        end
        if (lanes == '0) $fatal(1, "writeback with no lane");
        if ((lanes & ~track[id].expected) != '0) begin
          $fatal(1, "request %0d lanes %h not expected", id, lanes & ~track[id].expected);
        end
        if ((lanes & track[id].written) != '0) begin
          $fatal(1, "request %0d lanes %h written back twice", id, lanes & track[id].written);
        end
        if ((lanes & ~track[id].known) != '0) begin
          $fatal(1, "request %0d lanes %h written back before their data", id,
                 lanes & ~track[id].known);
        end
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (lanes[lane] && (l1_ws_wb_w.data[lane] !== track[id].data[lane])) begin
            $fatal(1, "request %0d lane %0d data %h, expected %h", id, lane, l1_ws_wb_w.data[lane],
                   track[id].data[lane]);
          end
        end
        track[id].written |= lanes;
        if ((lanes & track[id].replayed) != '0 && (lanes & ~track[id].replayed) != '0) begin
          mixed_writebacks++;
        end
        wb_seen++;
        lanes_seen += $countones(lanes);
        last_progress = cycle;
        retire_if_done(id);
      end
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  function automatic void drive_ready();
    if (accept_stall_left > 0) begin
      accept_stall_left--;
      ws_l1_accept_ready_a = 1'b0;
    end else if ($urandom_range(999) < stall_percent) begin
      accept_stall_left    = $urandom_range(stall_max);
      ws_l1_accept_ready_a = 1'b0;
    end else begin
      ws_l1_accept_ready_a = $urandom_range(99) < accept_ready_percent;
    end
    if (wb_stall_left > 0) begin
      wb_stall_left--;
      ws_l1_wb_ready_w = 1'b0;
    end else if ($urandom_range(999) < stall_percent) begin
      wb_stall_left    = $urandom_range(stall_max);
      ws_l1_wb_ready_w = 1'b0;
    end else begin
      ws_l1_wb_ready_w = $urandom_range(99) < wb_ready_percent;
    end
    if (accept_hold) ws_l1_accept_ready_a = 1'b0;
    if (wb_hold) ws_l1_wb_ready_w = 1'b0;
  endfunction

  // Lane data of the access that was in D1 last cycle. Lanes it does not
  // read carry random words, which must not reach a writeback.
  function automatic void drive_data();
    for (int lane = 0; lane < NUM_LANES; lane++) data_resp_lanes_d2[lane] = $urandom;
    if (stage_d1.valid && track.exists(stage_d1.id)) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (stage_d1.data[lane]) track[stage_d1.id].data[lane] = data_resp_lanes_d2[lane];
        if (stage_d1.zero[lane]) track[stage_d1.id].data[lane] = '0;
      end
      track[stage_d1.id].known |= stage_d1.data | stage_d1.zero;
      if (stage_d1.replay) track[stage_d1.id].replayed |= stage_d1.data;
    end
  endfunction

  function automatic void drive_command();
    l1_wcmd_t cmd;
    cmd = '0;
    if (stage_t2.valid) begin
      cmd.valid  = 1'b1;
      cmd.replay = stage_t2.replay;
      cmd.load   = track[stage_t2.id].load;
      cmd.first  = stage_t2.first;
      cmd.last   = stage_t2.last;
      cmd.warp   = track[stage_t2.id].warp;
      cmd.tag    = track[stage_t2.id].tag;
      cmd.dst    = track[stage_t2.id].dst;
      cmd.reject = stage_t2.reject;
      cmd.data   = stage_t2.data;
      cmd.zero   = stage_t2.zero;
      if (stage_t2.last && !stage_t2.replay) begin
        track[stage_t2.id].last_sent  = 1'b1;
        track[stage_t2.id].last_cycle = cycle;
      end
    end else begin
      // Idle command fields are don't-care
      cmd       = $bits(l1_wcmd_t)'({$urandom, $urandom, $urandom, $urandom});
      cmd.valid = 1'b0;
    end
    tag_resp_cmd_t2 = cmd;
  endfunction

  // The coalescer's choice at C: a ready replay first, else the next access
  // of the head request, each only with the reservations it needs.
  function automatic void drive_coalescer();
    int replay_index;
    bit record_ok;
    bit accept_ok;

    co_resp_record_take_c = 1'b0;
    co_resp_accept_take_c = 1'b0;
    stage_c               = '{default: 0};
    record_ok             = resp_co_record_ok_c;
    accept_ok             = resp_co_accept_ok_c;
    if ($urandom_range(99) < bubble_percent) return;

    replay_index = -1;
    foreach (replays[i]) begin
      if (replays[i].ready <= cycle) begin
        replay_index = i;
        break;
      end
    end

    if (replay_index >= 0 && record_ok) begin
      replay_t replay;
      replay = replays[replay_index];
      replays.delete(replay_index);
      stage_c.valid         = 1'b1;
      stage_c.replay        = 1'b1;
      stage_c.id            = replay.id;
      stage_c.data          = replay.lanes;
      co_resp_record_take_c = 1'b1;
      replays_sent++;
      return;
    end

    if (request_queue.size() != 0) begin
      request_t request;
      access_t  access;
      bit       first;
      bit       last;
      request = request_queue[0];
      first   = access_index == 0;
      last    = access_index == request.accesses.size() - 1;
      if (first && (!accept_ok || (request.load && !record_ok))) begin
        first_take_blocked++;
        return;
      end
      access         = request.accesses[access_index];
      stage_c.valid  = 1'b1;
      stage_c.id     = request.id;
      stage_c.first  = first;
      stage_c.last   = last;
      stage_c.data   = access.data;
      stage_c.reject = access.reject;
      stage_c.zero   = first ? request.zero : '0;
      if (first) begin
        co_resp_accept_take_c = 1'b1;
        co_resp_record_take_c = request.load;
      end

      // Missed lanes come back as one or two replays once the access has
      // passed T2
      if (access.miss != '0) begin
        lane_mask_t part;
        part = access.miss & random_mask(50);
        if (part != '0 && part != access.miss) begin
          replays.push_back('{request.id, part, cycle + 3 + $urandom_range(REPLAY_DELAY_MAX)});
          replays.push_back('{request.id, access.miss & ~part,
                            cycle + 3 + $urandom_range(REPLAY_DELAY_MAX)});
        end else begin
          replays.push_back('{request.id, access.miss, cycle + 3 + $urandom_range(REPLAY_DELAY_MAX)
                            });
        end
      end

      if (last) begin
        void'(request_queue.pop_front());
        access_index = 0;
      end else begin
        access_index++;
      end
    end
  endfunction

  // One cycle of stimulus, applied at the falling edge
  task automatic step();
    @(negedge clk);
    apply();
  endtask

  function automatic void apply();
    drive_data();
    drive_command();
    stage_d1 = stage_t2;
    stage_t2 = stage_t1;
    stage_t1 = stage_c;
    if (generate_enable && request_queue.size() < 2 && ($urandom_range(99) < request_percent)) begin
      queue_request($urandom_range(99) < load_percent, $urandom_range(1, max_accesses));
    end
    drive_coalescer();
    drive_ready();
    if (cycle - last_progress > WATCHDOG) begin
      $fatal(1, "no progress for %0d cycles, %0d requests outstanding", WATCHDOG, track.size());
    end
  endfunction

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain(string name);
    int waited;
    generate_enable = 1'b0;
    accept_hold     = 1'b0;
    wb_hold         = 1'b0;
    waited          = 0;
    while (!model_idle()) begin
      step();
      waited++;
      if (waited > 50000) $fatal(1, "%s: traffic did not drain", name);
    end
    repeat (4) step();
    if (l1_ws_accept_valid_a || l1_ws_wb_valid_w) $fatal(1, "%s: ports busy after drain", name);
  endtask

  function automatic void set_defaults();
    request_percent      = 60;
    load_percent         = 75;
    bubble_percent       = 10;
    max_accesses         = 4;
    miss_percent         = 30;
    reject_percent       = 10;
    zero_percent         = 5;
    accept_ready_percent = 80;
    wb_ready_percent     = 80;
    stall_percent        = 5;
    stall_max            = 200;
    accept_hold          = 1'b0;
    wb_hold              = 1'b0;
    accept_stall_left    = 0;
    wb_stall_left        = 0;
    full_mask            = 1'b0;
    generate_enable      = 1'b0;
  endfunction

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  // Hit latency: command in D1, writeback valid two cycles later with both
  // ports ready
  task automatic test_latency();
    request_t request;
    longint   command_cycle;

    set_defaults();
    stall_percent        = 0;
    accept_ready_percent = 100;
    wb_ready_percent     = 100;
    bubble_percent       = 0;
    for (int n = 0; n < 20; n++) begin
      if (!new_request(1'b1, 1, 0, 0, 0, request)) $fatal(1, "latency: no free tag");
      request.accesses[0].data |= request.accesses[0].reject | request.accesses[0].miss;
      request.accesses[0].reject = '0;
      request.accesses[0].miss   = '0;
      request.accesses[0].data |= lane_mask_t'(1);
      track[request.id].reject   = '0;
      track[request.id].expected = request.accesses[0].data;
      request_queue.push_back(request);
      while (!stage_t2.valid) step();
      step();
      command_cycle = cycle;
      step();
      if (l1_ws_wb_valid_w) $fatal(1, "latency: writeback one cycle after the command");
      step();
      if (!l1_ws_wb_valid_w || cycle != command_cycle + 2) begin
        $fatal(1, "latency: writeback not valid two cycles after the command");
      end
      drain("latency");
    end
    $display("latency: writeback valid two cycles after the command, 20 loads");
  endtask

  // Back-to-back single-access hit loads with both ports ready keep up one
  // request per cycle, so the reservations never hold C
  task automatic test_throughput();
    localparam int REQUESTS = 300;
    int     accepts_before;
    longint start;

    set_defaults();
    stall_percent        = 0;
    accept_ready_percent = 100;
    wb_ready_percent     = 100;
    bubble_percent       = 0;
    miss_percent         = 0;
    reject_percent       = 0;
    zero_percent         = 0;
    full_mask            = 1'b1;
    for (int n = 0; n < REQUESTS; n++) queue_request(1'b1, 1);
    accepts_before = accepts_seen;
    start          = cycle;
    while (accepts_seen - accepts_before < REQUESTS) begin
      step();
      if (cycle - start > 2 * REQUESTS) $fatal(1, "throughput: requests stalled");
    end
    if (real'(REQUESTS) / real'(cycle - start) < 0.95) begin
      $fatal(1, "throughput: %0d requests in %0d cycles", REQUESTS, cycle - start);
    end
    $display("throughput: %0d single-access loads accepted in %0d cycles", REQUESTS, cycle - start);
    drain("throughput");
  endtask

  // Uncoalesced hit loads with the writeback port held: every request that
  // got its record is accepted although no writeback leaves
  task automatic test_wb_stall_uncoalesced();
    int accepts_before;
    int requests;

    set_defaults();
    stall_percent        = 0;
    accept_ready_percent = 100;
    bubble_percent       = 0;
    miss_percent         = 0;
    reject_percent       = 0;
    zero_percent         = 0;
    full_mask            = 1'b1;
    wb_hold              = 1'b1;
    accepts_before       = accepts_seen;
    requests             = RECORDS + 3;
    for (int n = 0; n < requests; n++) queue_request(1'b1, NUM_LANES);
    run(requests * NUM_LANES + 200);
    if (accepts_seen - accepts_before != RECORDS) begin
      $fatal(1, "writeback stall: %0d requests accepted, expected %0d",
             accepts_seen - accepts_before, RECORDS);
    end
    wb_hold = 1'b0;
    drain("writeback stall");
    $display("writeback stall: %0d uncoalesced loads accepted with the writeback port held",
             RECORDS);
  endtask

  // Replays of a request whose accept is held gather into its record
  task automatic test_accept_stall_replays();
    int mixed_before;

    set_defaults();
    mixed_before    = mixed_writebacks;
    accept_hold     = 1'b1;
    miss_percent    = 60;
    max_accesses    = 3;
    load_percent    = 100;
    generate_enable = 1'b1;
    for (int n = 0; n < 5; n++) begin
      run(300);
      accept_hold = 1'b0;
      run(20);
      accept_hold = 1'b1;
    end
    drain("accept stall");
    if (mixed_writebacks == mixed_before) begin
      $fatal(1, "accept stall: no writeback held both replayed and hit lanes");
    end
    $display("accept stall: %0d writebacks joined replayed and hit lanes",
             mixed_writebacks - mixed_before);
  endtask

  // Capacity after traffic. With no traffic in flight, exactly RECORDS
  // records and ACCEPT_DEPTH accept slots can be reserved, so none was lost.
  task automatic check_capacity(string name);
    int records;
    int accepts;

    // Loads of one lane hold their record until their writeback
    set_defaults();
    stall_percent        = 0;
    bubble_percent       = 0;
    accept_ready_percent = 100;
    wb_hold              = 1'b1;
    for (int n = 0; n < RECORDS + 2; n++) begin
      request_t request;
      if (!new_request(1'b1, 1, 0, 0, 0, request)) $fatal(1, "%s: no free tag", name);
      request.accesses[0] = '{default: '0};
      request.accesses[0].data = lane_mask_t'(1);
      track[request.id].reject = '0;
      track[request.id].expected = lane_mask_t'(1);
      request_queue.push_back(request);
    end
    records = 0;
    repeat (RECORDS * 4 + 20) begin
      step();
      if (stage_t1.valid && stage_t1.first) records++;
    end
    if (records != RECORDS) begin
      $fatal(1, "%s: %0d records reserved, expected %0d", name, records, RECORDS);
    end
    drain(name);

    // Stores hold their accept slot until the accept leaves
    set_defaults();
    stall_percent  = 0;
    bubble_percent = 0;
    accept_hold    = 1'b1;
    for (int n = 0; n < ACCEPT_DEPTH + 2; n++) queue_request(1'b0, 1);
    accepts = 0;
    repeat (ACCEPT_DEPTH * 4 + 20) begin
      step();
      if (stage_t1.valid && stage_t1.first) accepts++;
    end
    if (accepts != ACCEPT_DEPTH) begin
      $fatal(1, "%s: %0d accept slots reserved, expected %0d", name, accepts, ACCEPT_DEPTH);
    end
    drain(name);
  endtask

  // Reset with traffic in flight, then traffic from the first cycle after
  task automatic test_reset_mid();
    set_defaults();
    generate_enable = 1'b1;
    run(700 + $urandom_range(300));
    @(negedge clk);
    rst_n                 = 1'b0;
    co_resp_record_take_c = 1'b0;
    co_resp_accept_take_c = 1'b0;
    tag_resp_cmd_t2       = '0;
    repeat (3) @(negedge clk);
    if (l1_ws_accept_valid_a || l1_ws_wb_valid_w) $fatal(1, "reset: valid output high");
    clear_model();
    queue_request(1'b1, 1);
    bubble_percent = 0;
    rst_n          = 1'b1;
    last_progress  = cycle;
    apply();
    if (!stage_c.valid) $fatal(1, "reset: no access in the first cycle after reset");
    bubble_percent = 10;
    run(2000);
    drain("reset mid");
    $display("reset mid: traffic dropped and restarted from the first cycle");
  endtask

  task automatic run_random(string name, int cycles);
    int accepts_before;
    int lanes_before;
    accepts_before  = accepts_seen;
    lanes_before    = lanes_seen;
    generate_enable = 1'b1;
    run(cycles);
    drain(name);
    check_capacity(name);
    $display("%s: %0d requests accepted, %0d lanes written back", name,
             accepts_seen - accepts_before, lanes_seen - lanes_before);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    cycle                 = 0;
    reset_edges           = 0;
    last_progress         = 0;
    next_id               = 0;
    accepts_seen          = 0;
    wb_seen               = 0;
    lanes_seen            = 0;
    replays_sent          = 0;
    mixed_writebacks      = 0;
    first_take_blocked    = 0;
    rst_n                 = 1'b0;
    co_resp_record_take_c = 1'b0;
    co_resp_accept_take_c = 1'b0;
    tag_resp_cmd_t2       = '0;
    data_resp_lanes_d2    = '0;
    ws_l1_accept_ready_a  = 1'b0;
    ws_l1_wb_ready_w      = 1'b0;
    set_defaults();
    clear_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_latency();
    test_throughput();
    check_capacity("after reset");
    test_wb_stall_uncoalesced();
    check_capacity("writeback stall");
    test_accept_stall_replays();
    check_capacity("accept stall");

    set_defaults();
    run_random("random default", 6000);

    set_defaults();
    stall_percent = 20;
    stall_max     = 300;
    miss_percent  = 50;
    run_random("random long stalls", 8000);

    set_defaults();
    max_accesses         = 32;
    accept_ready_percent = 30;
    wb_ready_percent     = 20;
    run_random("random uncoalesced", 8000);

    set_defaults();
    bubble_percent       = 0;
    request_percent      = 100;
    accept_ready_percent = 100;
    wb_ready_percent     = 100;
    stall_percent        = 0;
    max_accesses         = 1;
    run_random("random full rate", 4000);

    test_reset_mid();

    $display("%0d accepts, %0d writebacks, %0d lanes, %0d replays, %0d mixed, %0d first held",
             accepts_seen, wb_seen, lanes_seen, replays_sent, mixed_writebacks, first_take_blocked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
