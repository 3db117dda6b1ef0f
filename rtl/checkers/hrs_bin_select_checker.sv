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
    input logic          [N_SLOTS-1:0][ INDEX_W-1:0] slot_bin_first,
    input logic          [N_SLOTS-1:0][SAMPLE_W-1:0] slot_bin_count,
    input logic                                      bs_in_valid,
    input hrs_block_sb_t                             bs_in_sb,
    input logic                                      bs_out_valid,
    input hrs_block_sb_t                             bs_out_sb,
    input logic          [INDEX_W-1:0]               bs_out_bin,
    input logic signed   [SAMPLE_W+1:0]              span_first_s1,
    input logic signed   [SAMPLE_W+1:0]              span_stop_s1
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

  // ==========================================================================
  // Span of each block
  // ==========================================================================

  // The span of a block is the one its slot held at the block's first beat.
  // The slot of a chirp's last block can be loaded by the next chirp while
  // the block's tail still passes, so a later table value must not count.
  int block_first_q;
  int block_stop_q;
  int bin_q;
  int beat_first;
  int beat_stop;
  int beat_bin;

  always_comb begin
    beat_bin   = bs_in_sb.first ? 0 : bin_q;
    beat_first = block_first_q;
    beat_stop  = block_stop_q;
    if (bs_in_sb.first) begin
      beat_first = int'(slot_bin_first[bs_in_sb.slot]);
      beat_stop  = beat_first + int'(slot_bin_count[bs_in_sb.slot]) - 1;
      if (beat_stop >= 1 << bs_in_sb.log2n) begin
        beat_stop = (1 << bs_in_sb.log2n) - 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_q         <= 0;
      block_first_q <= 0;
      block_stop_q  <= -1;
    end else if (be_en && bs_in_valid) begin
      bin_q         <= beat_bin + 1;
      block_first_q <= beat_first;
      block_stop_q  <= beat_stop;
    end
  end

  // Expected output, two enabled cycles behind the input
  logic kept_d1;
  logic kept_d2;
  int   bin_d1;
  int   bin_d2;
  int   first_d1;
  int   first_d2;
  int   stop_d1;
  int   stop_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_d1 <= 1'b0;
      kept_d2 <= 1'b0;
    end else if (be_en) begin
      kept_d1 <= bs_in_valid && beat_bin >= beat_first && beat_bin <= beat_stop;
      kept_d2 <= kept_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      bin_d1   <= beat_bin;
      bin_d2   <= bin_d1;
      first_d1 <= beat_first;
      first_d2 <= first_d1;
      stop_d1  <= beat_stop;
      stop_d2  <= stop_d1;
    end
  end

  // The unit's own bounds load on an accepted first beat and on no other
  logic span_taken_q;
  logic take_span;

  assign take_span = be_en && bs_in_valid && bs_in_sb.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_taken_q <= 1'b0;
    end else if (take_span) begin
      span_taken_q <= 1'b1;
    end
  end

  span_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      span_taken_q && !take_span |=> $stable(span_first_s1) && $stable(span_stop_s1))
  else $error("%m: span changed to %0d to %0d without a first beat", span_first_s1, span_stop_s1);

  span_of_first_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n) be_en |-> bs_out_valid == kept_d2)
  else
    $error(
        "%m: bin %0d %s, span %0d to %0d at its block's first beat",
        bin_d2,
        bs_out_valid ? "kept" : "dropped",
        first_d2,
        stop_d2
    );

  kept_bin_index_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && bs_out_valid |-> int'(bs_out_bin) == bin_d2)
  else $error("%m: kept bin %0d where bin %0d was expected", bs_out_bin, bin_d2);

endmodule

bind hrs_bin_select hrs_bin_select_checker #(
    .LOG2_NMAX(LOG2_NMAX)
) bin_select_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .be_en         (be_en),
    .slot_bin_first(slot_bin_first),
    .slot_bin_count(slot_bin_count),
    .bs_in_valid   (bs_in_valid),
    .bs_in_sb      (bs_in_sb),
    .bs_out_valid  (bs_out_valid),
    .bs_out_sb     (bs_out_sb),
    .bs_out_bin    (bs_out_bin),
    .span_first_s1 (span_first_s1),
    .span_stop_s1  (span_stop_s1)
);
