// ----------------------------------------------------------------------------
// hrs_bin_select_checker.sv : bin selection block assertions
// ----------------------------------------------------------------------------

module hrs_bin_select_checker
  import hrs_pkg::*;
#(
    parameter int LOG2_NMAX = 11
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      be_en,
    input logic          [N_SLOTS-1:0][SAMPLE_W-1:0] slot_bin_count,
    input logic                                      bs_in_valid,
    input hrs_block_sb_t                             bs_in_sb,
    input logic                                      bs_out_valid,
    input hrs_block_sb_t                             bs_out_sb,
    input logic          [INDEX_W-1:0]               bs_out_bin
);

  // ==========================================================================
  // Blocks
  // ==========================================================================

  hrs_block_checker u_in_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .be_en(be_en),
      .valid(bs_in_valid),
      .sb   (bs_in_sb)
  );

  // A kept span is shorter than the block
  hrs_block_checker #(
      .CHECK_LENGTH(1'b0)
  ) u_out_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .be_en(be_en),
      .valid(bs_out_valid),
      .sb   (bs_out_sb)
  );

  log2n_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && bs_in_valid |-> bs_in_sb.log2n >= LOG2N_W'(MIN_LOG2N)
      && bs_in_sb.log2n <= LOG2N_W'(LOG2_NMAX))
  else $error("%m: log2n %0d out of range", bs_in_sb.log2n);

  count_multiple_of_four_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && bs_in_valid && bs_in_sb.first |-> slot_bin_count[bs_in_sb.slot][1:0] == 2'b00)
  else $error("%m: bin count %0d not a multiple of four", slot_bin_count[bs_in_sb.slot]);

  // ==========================================================================
  // Kept bins
  // ==========================================================================

  logic [INDEX_W-1:0] last_bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_bin <= '0;
    end else if (be_en && bs_out_valid) begin
      last_bin <= bs_out_bin;
    end
  end

  bins_consecutive_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && bs_out_valid && !bs_out_sb.first |-> bs_out_bin == last_bin + 1'b1)
  else $error("%m: bin %0d follows bin %0d", bs_out_bin, last_bin);

  bin_in_block_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && bs_out_valid |-> (SAMPLE_W)'(bs_out_bin) < (SAMPLE_W)'(1 << bs_out_sb.log2n))
  else $error("%m: bin %0d beyond the block", bs_out_bin);

endmodule

bind hrs_bin_select hrs_bin_select_checker #(
    .LOG2_NMAX(LOG2_NMAX)
) bin_select_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .be_en         (be_en),
    .slot_bin_count(slot_bin_count),
    .bs_in_valid   (bs_in_valid),
    .bs_in_sb      (bs_in_sb),
    .bs_out_valid  (bs_out_valid),
    .bs_out_sb     (bs_out_sb),
    .bs_out_bin    (bs_out_bin)
);
