// ============================================================================
// tb_gls_l1_reset.sv : L1 netlist reset from unknown state, Icarus
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_l1_reset;

  import yws_l1_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 64;
  localparam logic [11:0] ID_ADDR = 12'h000;
  localparam logic [23:0] ID_MAGIC = 24'h594C31;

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

  int          errors;
  int          cycle;
  int          credits;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  yws_l1 u_netlist (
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
  // Clock
  // ==========================================================================

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  // Valids, readies, the credit, APB ready and error and the interrupt.
  // Payloads may stay unknown while their valid is low.
  function automatic logic [8:0] control_outputs();
    return {
      l1_ws_credit_q,
      l1_ws_accept_valid_a,
      l1_ws_wb_valid_w,
      l1_cta_window_ready_x,
      l1_mem_req_valid_m,
      l1_mem_fill_ready_m,
      l1_apb_pready_x,
      l1_apb_pslverr_x,
      l1_irq_error_x
    };
  endfunction

  task automatic show_outputs();
    $display("      credit %b accept valid %b wb valid %b window ready %b", l1_ws_credit_q,
             l1_ws_accept_valid_a, l1_ws_wb_valid_w, l1_cta_window_ready_x);
    $display("      mem req valid %b fill ready %b pready %b pslverr %b irq %b",
             l1_mem_req_valid_m, l1_mem_fill_ready_m, l1_apb_pready_x, l1_apb_pslverr_x,
             l1_irq_error_x);
  endtask

  task automatic check_known(input string when);
    if ((^control_outputs()) === 1'bx) begin
      errors++;
      $display("[%0d] ERROR control output unknown %s", cycle, when);
      show_outputs();
    end
  endtask

  // Nothing is offered or pending while idle, so no valid may rise and no
  // error may be raised
  task automatic check_idle(input string when);
    if ({l1_ws_accept_valid_a, l1_ws_wb_valid_w, l1_mem_req_valid_m, l1_apb_pslverr_x,
         l1_irq_error_x} !== 5'b0) begin
      errors++;
      $display("[%0d] ERROR valid or error output not low %s", cycle, when);
      show_outputs();
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Every flop and RAM word starts unknown, and every input is driven idle
  initial begin
    errors                = 0;
    cycle                 = 0;
    credits               = 0;
    rst_n                 = 1'b1;
    ws_l1_req_valid_q     = 1'b0;
    ws_l1_req_q           = '0;
    ws_l1_accept_ready_a  = 1'b1;
    ws_l1_wb_ready_w      = 1'b1;
    cta_l1_window_valid_x = 1'b0;
    cta_l1_window_x       = '0;
    mem_l1_req_ready_m    = 1'b1;
    mem_l1_fill_valid_m   = 1'b0;
    mem_l1_fill_m         = '0;
    mem_l1_ack_valid_m    = 1'b0;
    mem_l1_ack_error_m    = 1'b0;
    apb_l1_psel_x         = 1'b0;
    apb_l1_penable_x      = 1'b0;
    apb_l1_pwrite_x       = 1'b0;
    apb_l1_paddr_x        = '0;
    apb_l1_pwdata_x       = '0;

    // Unknown start shown before the reset edge
    #2;
    if (l1_ws_credit_q !== 1'bx) begin
      errors++;
      $display("[%0d] ERROR l1_ws_credit_q is %b before reset, not unknown", cycle,
               l1_ws_credit_q);
    end
    rst_n = 1'b0;

    // Reset held, every control output low
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    #1 check_known("in reset");
    if (control_outputs() !== '0) begin
      errors++;
      $display("[%0d] ERROR control output not low in reset", cycle);
      show_outputs();
    end

    // Release and idle. The queue's credits come back once each.
    @(negedge clk) rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      cycle++;
      #1 check_known("after reset");
      check_idle("after reset");
      if (l1_ws_credit_q === 1'b1) credits++;
    end
    if (credits != REQ_DEPTH) begin
      errors++;
      $display("[%0d] ERROR %0d credits after reset, queue depth %0d", cycle, credits, REQ_DEPTH);
    end
    if ({l1_cta_window_ready_x, l1_mem_fill_ready_m, l1_apb_pready_x} !== 3'b111) begin
      errors++;
      $display("[%0d] ERROR ready output low after reset", cycle);
      show_outputs();
    end

    // One register read, so the APB response is seen driven
    @(negedge clk);
    apb_l1_psel_x   = 1'b1;
    apb_l1_paddr_x  = ID_ADDR;
    apb_l1_pwrite_x = 1'b0;
    @(negedge clk);
    apb_l1_penable_x = 1'b1;
    #1;
    while (l1_apb_pready_x !== 1'b1) begin
      @(posedge clk);
      cycle++;
      #1 check_known("in register read");
      if (cycle > RESET_CYCLES + IDLE_CYCLES + 32) begin
        errors++;
        $display("[%0d] ERROR no APB response", cycle);
        break;
      end
      @(negedge clk);
    end
    if (l1_apb_prdata_x !== {ID_MAGIC, 8'(NUM_LANES)} || l1_apb_pslverr_x !== 1'b0) begin
      errors++;
      $display("[%0d] ERROR identification read gives %h, pslverr %b", cycle, l1_apb_prdata_x,
               l1_apb_pslverr_x);
    end else begin
      $display("[%0d] identification %h", cycle, l1_apb_prdata_x);
    end
    @(negedge clk);
    apb_l1_psel_x    = 1'b0;
    apb_l1_penable_x = 1'b0;
    repeat (4) begin
      @(posedge clk);
      cycle++;
      #1 check_known("after register read");
      check_idle("after register read");
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
