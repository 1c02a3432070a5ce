// ============================================================================
// yws_l1_window_bfm.sv : shared-memory window writes
// ============================================================================

module yws_l1_window_bfm
  import yws_l1_pkg::*;
  import yws_l1_tb_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    output logic       cta_l1_window_valid_x,
    input  logic       l1_cta_window_ready_x,
    output l1_window_t cta_l1_window_x
);

  longint last_edge = 0;

  initial begin
    cta_l1_window_valid_x = 1'b0;
    cta_l1_window_x       = '0;
  end

  // Valid may rise in reset and is held until the block takes the write
  task automatic write(input l1_window_t window);
    @(negedge clk);
    cta_l1_window_valid_x = 1'b1;
    cta_l1_window_x       = window;
    forever begin
      @(posedge clk);
      if (rst_n === 1'b1 && $isunknown(l1_cta_window_ready_x)) error("window ready unknown");
      if (rst_n === 1'b1 && l1_cta_window_ready_x === 1'b1) break;
    end
    last_edge = cycle;
    if (model != null) model.set_window(window.warp, int'(window.base), int'(window.size));
    progress();
    @(negedge clk);
    cta_l1_window_valid_x = 1'b0;
    cta_l1_window_x       = '0;
  endtask

endmodule
