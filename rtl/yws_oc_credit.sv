// ============================================================================
// yws_oc_credit.sv : credit counter for one pipe of one port
// ============================================================================

module yws_oc_credit
  import yws_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                pipe_ws_credit_d,
    input  logic                credit_take_x,
    output logic [CREDIT_W-1:0] credit_count_x,
    output logic                credit_over_x
);

  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;
  localparam logic [CREDIT_W-1:0] CREDIT_ONE = 1;

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= pipe_ws_credit_d;
    end
  end

  // ==========================================================================
  // Counter
  // ==========================================================================

  // A pulse that would pass the maximum is dropped and reported
  logic [CREDIT_W-1:0] count_q;
  logic                count_en;
  logic                over_x;

  assign over_x   = credit_q & ~credit_take_x & (count_q == CREDIT_MAX);
  assign count_en = (credit_q ^ credit_take_x) & ~over_x;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= credit_q ? count_q + CREDIT_ONE : count_q - CREDIT_ONE;
    end
  end

  assign credit_count_x = count_q;
  assign credit_over_x  = over_x;

endmodule
