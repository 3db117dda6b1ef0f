// ----------------------------------------------------------------------------
// hrs_bin_select.sv : range bin span selection
// ----------------------------------------------------------------------------

module hrs_bin_select
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter int LOG2_NMAX = 11
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      be_en,
    input  logic          [N_SLOTS-1:0][ INDEX_W-1:0] slot_bin_first,
    input  logic          [N_SLOTS-1:0][SAMPLE_W-1:0] slot_bin_count,
    input  logic                                      bs_in_valid,
    input  logic          [N_LANES-1:0][ 2*W_OUT-1:0] bs_in_data,
    input  hrs_block_sb_t                             bs_in_sb,
    output logic                                      bs_out_valid,
    output logic          [N_LANES-1:0][ 2*W_OUT-1:0] bs_out_data,
    output hrs_block_sb_t                             bs_out_sb,
    output logic          [INDEX_W-1:0]               bs_out_bin
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  // Bin bounds carry a sign so that an empty span (count zero) compares
  // below its first bin.
  localparam int W_BOUND = SAMPLE_W + 2;

  if (LOG2_NMAX > INDEX_W) begin : g_width_check
    $error("hrs_bin_select: LOG2_NMAX above %0d", INDEX_W);
  end

  logic accept;

  assign accept = be_en && bs_in_valid;

  // ==========================================================================
  // Bin index
  // ==========================================================================

  logic [INDEX_W-1:0] bin_next;
  logic [INDEX_W-1:0] bin_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_next <= '0;
    end else if (accept) begin
      bin_next <= bin_index + INDEX_W'(1);
    end
  end

  assign bin_index = bs_in_sb.first ? '0 : bin_next;

  // ==========================================================================
  // Span bounds
  // ==========================================================================

  // The slot table is read on the first beat of a block only, and its span
  // is held for the rest of the block. The slot can be freed and loaded by
  // the next chirp while the discarded tail of a chirp's last block passes.
  logic                      take_span;
  logic signed [W_BOUND-1:0] span_first;
  logic signed [W_BOUND-1:0] span_end;
  logic signed [W_BOUND-1:0] block_end;
  logic signed [W_BOUND-1:0] span_stop;

  assign take_span = accept && bs_in_sb.first;

  assign span_first = W_BOUND'(slot_bin_first[bs_in_sb.slot]);
  assign span_end   = span_first + W_BOUND'(slot_bin_count[bs_in_sb.slot]) - W_BOUND'(1);
  assign block_end  = (W_BOUND'(1) <<< bs_in_sb.log2n) - W_BOUND'(1);
  assign span_stop  = span_end < block_end ? span_end : block_end;

  logic signed   [W_BOUND-1:0]              bin_s1;
  logic signed   [W_BOUND-1:0]              span_first_s1;
  logic signed   [W_BOUND-1:0]              span_stop_s1;
  logic                                     valid_s1;
  hrs_block_sb_t                            sb_s1;
  logic          [N_LANES-1:0][2*W_OUT-1:0] data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (be_en) begin
      valid_s1 <= bs_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      bin_s1 <= W_BOUND'(bin_index);
      sb_s1 <= bs_in_sb;
      data_s1 <= bs_in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (take_span) begin
      span_first_s1 <= span_first;
      span_stop_s1 <= span_stop;
    end
  end

  // ==========================================================================
  // Selection
  // ==========================================================================

  logic          keep;
  hrs_block_sb_t sb_kept;

  assign keep = bin_s1 >= span_first_s1 && bin_s1 <= span_stop_s1;

  always_comb begin
    sb_kept = sb_s1;
    sb_kept.first = bin_s1 == span_first_s1;
    sb_kept.last = bin_s1 == span_stop_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bs_out_valid <= 1'b0;
    end else if (be_en) begin
      bs_out_valid <= valid_s1 && keep;
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      bs_out_sb   <= sb_kept;
      bs_out_bin  <= INDEX_W'(bin_s1);
      bs_out_data <= data_s1;
    end
  end

endmodule
