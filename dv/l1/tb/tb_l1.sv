// ============================================================================
// tb_l1.sv : L1 top-level testbench harness
// ============================================================================

module tb_l1;

  import yws_l1_pkg::*;
  import yws_l1_model_pkg::*;
  import yws_l1_tb_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int END_DRAIN = 200_000;
  localparam int END_QUIET = 40;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic        clk;
  logic        rst_n;

  logic        ws_l1_req_valid_q;
  l1_req_t     ws_l1_req_q;
  logic        l1_ws_credit_q;
  logic        l1_ws_accept_valid_a;
  logic        ws_l1_accept_ready_a;
  l1_accept_t  l1_ws_accept_a;
  logic        l1_ws_wb_valid_w;
  logic        ws_l1_wb_ready_w;
  l1_wb_t      l1_ws_wb_w;

  logic        cta_l1_window_valid_x;
  logic        l1_cta_window_ready_x;
  l1_window_t  cta_l1_window_x;

  logic        l1_mem_req_valid_m;
  logic        mem_l1_req_ready_m;
  l1_mem_req_t l1_mem_req_m;
  logic        mem_l1_fill_valid_m;
  logic        l1_mem_fill_ready_m;
  l1_fill_t    mem_l1_fill_m;
  logic        mem_l1_ack_valid_m;
  logic        mem_l1_ack_error_m;

  logic        apb_l1_psel_x;
  logic        apb_l1_penable_x;
  logic        apb_l1_pwrite_x;
  logic [11:0] apb_l1_paddr_x;
  logic [31:0] apb_l1_pwdata_x;
  logic [31:0] l1_apb_prdata_x;
  logic        l1_apb_pready_x;
  logic        l1_apb_pslverr_x;
  logic        l1_irq_error_x;

  // ==========================================================================
  // Clock and cycle count
  // ==========================================================================

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  // Flops start from random values, and those behind an internal reset that
  // starts asserted only reset on the first edge, so the bound checkers skip
  // that edge as the port checks below do
  initial begin
    cycle = 0;
    $assertoff(0, u_l1);
    @(negedge clk);
    $asserton(0, u_l1);
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Block
  // ==========================================================================

  yws_l1 u_l1 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ws_l1_req_valid_q    (ws_l1_req_valid_q),
      .ws_l1_req_q          (ws_l1_req_q),
      .l1_ws_credit_q       (l1_ws_credit_q),
      .l1_ws_accept_valid_a (l1_ws_accept_valid_a),
      .ws_l1_accept_ready_a (ws_l1_accept_ready_a),
      .l1_ws_accept_a       (l1_ws_accept_a),
      .l1_ws_wb_valid_w     (l1_ws_wb_valid_w),
      .ws_l1_wb_ready_w     (ws_l1_wb_ready_w),
      .l1_ws_wb_w           (l1_ws_wb_w),
      .cta_l1_window_valid_x(cta_l1_window_valid_x),
      .l1_cta_window_ready_x(l1_cta_window_ready_x),
      .cta_l1_window_x      (cta_l1_window_x),
      .l1_mem_req_valid_m   (l1_mem_req_valid_m),
      .mem_l1_req_ready_m   (mem_l1_req_ready_m),
      .l1_mem_req_m         (l1_mem_req_m),
      .mem_l1_fill_valid_m  (mem_l1_fill_valid_m),
      .l1_mem_fill_ready_m  (l1_mem_fill_ready_m),
      .mem_l1_fill_m        (mem_l1_fill_m),
      .mem_l1_ack_valid_m   (mem_l1_ack_valid_m),
      .mem_l1_ack_error_m   (mem_l1_ack_error_m),
      .apb_l1_psel_x        (apb_l1_psel_x),
      .apb_l1_penable_x     (apb_l1_penable_x),
      .apb_l1_pwrite_x      (apb_l1_pwrite_x),
      .apb_l1_paddr_x       (apb_l1_paddr_x),
      .apb_l1_pwdata_x      (apb_l1_pwdata_x),
      .l1_apb_prdata_x      (l1_apb_prdata_x),
      .l1_apb_pready_x      (l1_apb_pready_x),
      .l1_apb_pslverr_x     (l1_apb_pslverr_x),
      .l1_irq_error_x       (l1_irq_error_x)
  );

  // ==========================================================================
  // Bus-functional models
  // ==========================================================================

  yws_l1_requester_bfm u_requester (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ws_l1_req_valid_q   (ws_l1_req_valid_q),
      .ws_l1_req_q         (ws_l1_req_q),
      .l1_ws_credit_q      (l1_ws_credit_q),
      .l1_ws_accept_valid_a(l1_ws_accept_valid_a),
      .ws_l1_accept_ready_a(ws_l1_accept_ready_a),
      .l1_ws_accept_a      (l1_ws_accept_a),
      .l1_ws_wb_valid_w    (l1_ws_wb_valid_w),
      .ws_l1_wb_ready_w    (ws_l1_wb_ready_w),
      .l1_ws_wb_w          (l1_ws_wb_w)
  );

  yws_l1_mem_bfm u_mem (
      .clk                (clk),
      .rst_n              (rst_n),
      .l1_mem_req_valid_m (l1_mem_req_valid_m),
      .mem_l1_req_ready_m (mem_l1_req_ready_m),
      .l1_mem_req_m       (l1_mem_req_m),
      .mem_l1_fill_valid_m(mem_l1_fill_valid_m),
      .l1_mem_fill_ready_m(l1_mem_fill_ready_m),
      .mem_l1_fill_m      (mem_l1_fill_m),
      .mem_l1_ack_valid_m (mem_l1_ack_valid_m),
      .mem_l1_ack_error_m (mem_l1_ack_error_m)
  );

  yws_l1_window_bfm u_window (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cta_l1_window_valid_x(cta_l1_window_valid_x),
      .l1_cta_window_ready_x(l1_cta_window_ready_x),
      .cta_l1_window_x      (cta_l1_window_x)
  );

  yws_apb_bfm u_apb (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (apb_l1_psel_x),
      .penable(apb_l1_penable_x),
      .pwrite (apb_l1_pwrite_x),
      .paddr  (apb_l1_paddr_x),
      .pwdata (apb_l1_pwdata_x),
      .prdata (l1_apb_prdata_x),
      .pready (l1_apb_pready_x),
      .pslverr(l1_apb_pslverr_x)
  );

  // ==========================================================================
  // Test-facing calls
  // ==========================================================================

  bit   window_busy = 0;
  bit   apb_busy = 0;
  event dump_state;

  task automatic send(l1_req_t req);
    yws_l1_lanes::submit(req, 1'b0);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit system_idle();
    return rst_n === 1'b1 && u_requester.idle() && u_mem.idle() &&
        writes_received >= writes_expected && l1_mem_req_valid_m !== 1'b1;
  endfunction

  // State printed from one place, so that the loops are not repeated at
  // every call
  always @(dump_state) begin
    $display("[%0d] testbench state:", cycle);
    u_requester.show();
    u_mem.show();
    $display("  writes expected %0d, received %0d", writes_expected, writes_received);
  end

  task automatic hang(string message);
    ->dump_state;
    #1;
    fail(message);
  endtask

  task automatic wait_idle(int max_cycles);
    int waited;
    waited = 0;
    while (!system_idle()) begin
      if (waited++ >= max_cycles) hang($sformatf("not idle after %0d cycles", max_cycles));
      @(posedge clk);
    end
  endtask

  // Every queued request accepted, loads may still wait for data
  task automatic wait_accepted(int max_cycles);
    int waited;
    waited = 0;
    while (rst_n !== 1'b1 || !u_requester.accepts_done()) begin
      if (waited++ >= max_cycles) begin
        hang($sformatf("requests not accepted after %0d cycles", max_cycles));
      end
      @(posedge clk);
    end
  endtask

  // A window applies to requests that reach the block after it, so the warp
  // is held back until its requests are accepted and the write is taken
  task automatic set_window(warp_t warp, int base, int size);
    l1_window_t window;
    while (window_busy) @(posedge clk);
    window_busy = 1;
    u_requester.block_warp(int'(warp), 1);
    while (rst_n === 1'b1 && u_requester.warp_busy(int'(warp))) @(posedge clk);
    window.warp = warp;
    window.base = WINDOW_BASE_W'(base);
    window.size = WINDOW_SIZE_W'(size);
    u_window.write(window);
    window_base_of[warp] = int'(window.base);
    window_size_of[warp] = int'(window.size);
    u_requester.block_warp(int'(warp), 0);
    window_busy = 0;
  endtask

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    while (apb_busy) @(posedge clk);
    apb_busy = 1;
    u_apb.transfer(write, addr, wdata, rdata, slverr);
    apb_busy = 0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    if (slverr !== 1'b0) error($sformatf("APB read %03h returned PSLVERR", addr));
    if ($isunknown(data)) error($sformatf("APB read %03h returned unknown bits %h", addr, data));
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    logic        slverr;
    apb_access(1'b1, addr, data, unused, slverr);
    if (slverr !== 1'b0) error($sformatf("APB write %03h returned PSLVERR", addr));
  endtask

  // ==========================================================================
  // Reset control
  // ==========================================================================

  // The raw reset moves away from the clock edges and the block realigns it
  task automatic reset_assert();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    if (model != null) model.reset();
    foreach (window_base_of[warp]) begin
      window_base_of[warp] = 0;
      window_size_of[warp] = 0;
    end
  endtask

  task automatic reset_release();
    @(posedge clk);
    #2;
    rst_n               = 1'b1;
    reset_release_cycle = cycle;
    first_credit_cycle  = -1;
    first_request_cycle = -1;
    progress();
  endtask

  task automatic reset_block(int cycles);
    reset_assert();
    wait_cycles(cycles);
    reset_release();
  endtask

  // ==========================================================================
  // Port checks
  // ==========================================================================

  // Valid and ready outputs low while internal reset is asserted, up to the
  // second edge after rst_n rises. The first edge is skipped because flops
  // start from random values and reset on that edge.
  function automatic bit in_internal_reset();
    return rst_n !== 1'b1 || cycle <= reset_release_cycle + 1;
  endfunction

  always @(posedge clk) begin
    if (in_internal_reset() && cycle > 0) begin
      if (l1_ws_credit_q !== 1'b0 || l1_ws_accept_valid_a !== 1'b0 || l1_ws_wb_valid_w !== 1'b0 ||
          l1_cta_window_ready_x !== 1'b0 || l1_mem_req_valid_m !== 1'b0 ||
          l1_mem_fill_ready_m !== 1'b0 || l1_apb_pready_x !== 1'b0 || l1_irq_error_x !== 1'b0) begin
        error($sformatf(
              {
                "output not low in reset: credit %b accept %b writeback %b window ready %b ",
                "memory request %b fill ready %b pready %b interrupt %b"
              },
              l1_ws_credit_q,
              l1_ws_accept_valid_a,
              l1_ws_wb_valid_w,
              l1_cta_window_ready_x,
              l1_mem_req_valid_m,
              l1_mem_fill_ready_m,
              l1_apb_pready_x,
              l1_irq_error_x
              ));
      end
    end
  end

  // Ports come out of reset in fixed cycles, counted from the edge at which
  // internal reset ends
  always @(posedge clk) begin
    longint after;
    after = cycle - reset_release_cycle;
    if (rst_n === 1'b1 && reset_release_cycle >= 0 && after <= 6) begin
      if (after == 2 && (l1_apb_pready_x !== 1'b1 || l1_mem_fill_ready_m !== 1'b1)) begin
        error("pready or fill ready low in the first cycle after reset");
      end
      if (after == 2 && l1_ws_credit_q !== 1'b0) error("credit in the first cycle after reset");
      if (after == 3 && l1_cta_window_ready_x !== 1'b1) begin
        error("window ready low in the second cycle after reset");
      end
      if (after >= 3 && l1_ws_credit_q !== 1'b1) begin
        error($sformatf("credit pulse %0d after reset missing", after - 2));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 &&
        $isunknown({l1_cta_window_ready_x, l1_apb_pready_x, l1_irq_error_x})) begin
      error("window ready, pready or interrupt unknown out of reset");
    end
  end

  // Watchdog, cycle limit and model mismatches
  int model_errors_seen = 0;

  always @(posedge clk) begin
    if (system_idle()) last_progress = cycle;
    if (cycle - last_progress > longint'(watchdog_cycles)) begin
      hang($sformatf("no transfer for %0d cycles with work pending", watchdog_cycles));
    end
    if (cycle > max_cycles) fail($sformatf("cycle limit %0d reached", max_cycles));
    if (model != null && model.errors() > model_errors_seen) begin
      model_errors_seen = model.errors();
      error($sformatf("model reports %0d mismatches", model_errors_seen));
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "yws_l1_directed.svh"
  `include "yws_l1_random.svh"
  `include "yws_l1_rules.svh"
  `include "yws_l1_closure.svh"

  task automatic end_test();
    wait_idle(END_DRAIN);
    wait_cycles(END_QUIET);
    if (!system_idle() || l1_ws_accept_valid_a !== 1'b0 || l1_ws_wb_valid_w !== 1'b0) begin
      ->dump_state;
      error("traffic after the block went idle");
    end
    if (writes_received != writes_expected) begin
      error($sformatf("stores send %0d memory writes, memory received %0d", writes_expected,
                      writes_received));
    end
    if (u_requester.credits_held() != REQ_DEPTH) begin
      error($sformatf("%0d credits held when idle, queue depth %0d", u_requester.credits_held(),
                      REQ_DEPTH));
    end
    model.check_end();
    if (model.errors() != 0) error($sformatf("model reports %0d mismatches", model.errors()));
    $display("[%0d] %s seed %0d: %0d requests (%0d resends), %0d accepts, %0d writebacks", cycle,
             test_name, seed, count_requests, count_resends, count_accepts, count_writebacks);
    $display("[%0d] memory: %0d reads, %0d writes, %0d fills, %0d acknowledgements", cycle,
             count_mem_reads, count_mem_writes, count_fills, count_acks);
    if (errors_seen != 0) fail($sformatf("TEST FAILED with %0d errors", errors_seen));
    $display("TEST PASSED");
    $finish;
  endtask

  // The reset input makes a real falling edge before the first clock edge,
  // because the flops start from random values and reset on the edge.
  initial begin
    bit found;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_plusargs();
    model = new();
    $display("[0] test %s seed %0d, %s", test_name, seed, size_text());
    wait_cycles(pick_range(4, 8));
    reset_release();
    clear_counts();

    found = 0;
    run_directed(test_name, found);
    if (!found) run_model_test(test_name, found);
    if (!found) run_rules(test_name, found);
    if (!found) run_closure(test_name, found);
    if (!found) fail($sformatf("unknown test %s", test_name));
    end_test();
  end

endmodule
