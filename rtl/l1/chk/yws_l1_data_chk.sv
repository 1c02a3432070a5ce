// ============================================================================
// yws_l1_data_chk.sv : data array bank use checks
// ============================================================================

module yws_l1_data_chk
  import yws_l1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Unit ports. Data and row fields are not checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input l1_dcmd_t tag_data_cmd_t2,
    /* verilator lint_on UNUSEDSIGNAL */

    // Internal state
    input logic        [NUM_BANKS-1:0][NUM_LANES-1:0] lane_in_bank_d1,
    input bank_mask_t                                 read_bank_d1,
    input bank_mask_t                                 write_bank_d1,
    input bank_mask_t                                 fill_bank_d1,
    input shared_row_t [NUM_BANKS-1:0]                shared_row_d1
);

  // ==========================================================================
  // Command
  // ==========================================================================

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tag_data_cmd_t2.read, tag_data_cmd_t2.write, tag_data_cmd_t2.fill}
  ))
  else $error("data command flags are X");

  a_read_lanes_known :
  assert property (@(posedge clk) disable iff (!rst_n) tag_data_cmd_t2.read |-> !$isunknown(
      {tag_data_cmd_t2.lanes, tag_data_cmd_t2.shared}
  ))
  else $error("read lanes are X");

  a_write_words_known :
  assert property (@(posedge clk) disable iff (!rst_n) tag_data_cmd_t2.write |-> !$isunknown(
      {tag_data_cmd_t2.words, tag_data_cmd_t2.shared}
  ))
  else $error("write words are X");

  a_fill_known :
  assert property (@(posedge clk) disable iff (!rst_n) tag_data_cmd_t2.fill |-> !$isunknown(
      {tag_data_cmd_t2.fill_sectors, tag_data_cmd_t2.fill_row}
  ))
  else $error("fill sectors or row are X");

  a_fill_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_data_cmd_t2.fill |-> (tag_data_cmd_t2.fill_sectors != '0))
  else $error("fill with no sector");

  // ==========================================================================
  // Bank use
  // ==========================================================================

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (read_bank_d1 & write_bank_d1) == '0)
  else $error("banks %h read and written in one cycle", read_bank_d1 & write_bank_d1);

  a_read_fill_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (read_bank_d1 & fill_bank_d1) == '0)
  else $error("banks %h read and filled in one cycle", read_bank_d1 & fill_bank_d1);

  a_write_fill_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (write_bank_d1 & fill_bank_d1) == '0)
  else $error("banks %h written and filled in one cycle", write_bank_d1 & fill_bank_d1);

  // A shared write finds its row through its lanes, so every written bank
  // needs a lane in it
  a_shared_write_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tag_data_cmd_t2.write && tag_data_cmd_t2.shared) |->
      ((tag_data_cmd_t2.words & ~lane_banks(
      tag_data_cmd_t2.lanes, tag_data_cmd_t2.bank
  )) == '0))
  else $error("shared write to a bank without a lane");

  // Every lane of a shared access in one bank names one row
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_LANES-1:0] row_differs;

    always_comb begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        row_differs[lane] = lane_in_bank_d1[b][lane] &&
            (tag_data_cmd_t2.shared_row[lane] != shared_row_d1[b]);
      end
    end

    a_shared_row_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((tag_data_cmd_t2.read || tag_data_cmd_t2.write) && tag_data_cmd_t2.shared) |->
        (row_differs == '0))
    else $error("shared access names two rows in bank %0d", b);
  end

endmodule

bind yws_l1_data yws_l1_data_chk u_chk (.*);
