// ============================================================================
// yws_l1_data.sv : banked data array and lane crossbars
// ============================================================================

module yws_l1_data
  import yws_l1_pkg::*;
(
    input logic clk,
    // The array holds no control state, only the bound checker samples rst_n
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // Command from T2, visible in D1
    input l1_dcmd_t tag_data_cmd_t2,

    // Bank words routed to lanes in D2
    output lane_data_t data_resp_lanes_d2
);

  // Cache rows must stay in the lower half of every bank
  if (CACHE_ROWS > BANK_ROWS / 2) begin : g_rows_check
    $error("%0d cache rows do not fit below the shared rows", CACHE_ROWS);
  end

  l1_dcmd_t cmd_d1;

  assign cmd_d1 = tag_data_cmd_t2;

  // ==========================================================================
  // Bank use, D1
  // ==========================================================================

  // lane_in_bank[b][lane] marks an access lane whose word sits in bank b. A
  // shared access names one word per bank, so every marked lane of a bank
  // carries the same shared row and an OR of the marked rows selects it.
  logic        [NUM_BANKS-1:0][NUM_LANES-1:0] lane_in_bank_d1;
  bank_mask_t                                 read_bank_d1;
  bank_mask_t                                 write_bank_d1;
  bank_mask_t                                 fill_bank_d1;
  shared_row_t [NUM_BANKS-1:0]                shared_row_d1;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_in_bank_d1[b][lane] = cmd_d1.lanes[lane] && (cmd_d1.bank[lane] == bank_t'(b));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      shared_row_d1[b] = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        shared_row_d1[b] |= cmd_d1.shared_row[lane] & {SHARED_ROW_W{lane_in_bank_d1[b][lane]}};
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_use
    assign read_bank_d1[b] = cmd_d1.read && (|lane_in_bank_d1[b]);
  end

  assign write_bank_d1 = cmd_d1.write ? cmd_d1.words : '0;
  assign fill_bank_d1  = cmd_d1.fill ? sector_banks(cmd_d1.fill_sectors) : '0;

  // ==========================================================================
  // Banks
  // ==========================================================================

  word_t [NUM_BANKS-1:0] bank_rdata_d2;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic      enable;
    logic      write;
    bank_row_t row;
    word_t     wdata;

    // A fill and an access never share a bank, so the fill takes the bank
    // whenever its sector names it.
    assign enable = read_bank_d1[b] || write_bank_d1[b] || fill_bank_d1[b];
    assign write  = write_bank_d1[b] || fill_bank_d1[b];

    always_comb begin
      if (fill_bank_d1[b]) begin
        row = {1'b0, SHARED_ROW_W'(cmd_d1.fill_row)};
      end else if (cmd_d1.shared) begin
        row = {1'b1, shared_row_d1[b]};
      end else begin
        row = bank_row_t'(cmd_d1.row);
      end
    end

    assign wdata = fill_bank_d1[b] ? cmd_d1.fill_data[b] : cmd_d1.data[b];

    yws_ram_1rw #(
        .DEPTH(BANK_ROWS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk       (clk),
        .ram_enable(enable),
        .ram_write (write),
        .ram_addr  (row),
        .ram_wdata (wdata),
        .ram_rdata (bank_rdata_d2[b])
    );
  end

  // ==========================================================================
  // Lane crossbar, D2
  // ==========================================================================

  // Lane bank selects are registered with the read, so the D2 crossbar runs
  // from flops and the macro outputs only.
  lane_bank_t lane_bank_d2_q;

  always_ff @(posedge clk) begin
    if (cmd_d1.read) begin
      lane_bank_d2_q <= cmd_d1.bank;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      data_resp_lanes_d2[lane] = bank_rdata_d2[lane_bank_d2_q[lane]];
    end
  end

endmodule
