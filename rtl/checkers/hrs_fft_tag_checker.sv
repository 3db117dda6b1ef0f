// ----------------------------------------------------------------------------
// hrs_fft_tag_checker.sv : FFT sample tags at one point of the pipeline
// ----------------------------------------------------------------------------

module hrs_fft_tag_checker #(
    parameter int    LOG2_NMAX = 11,
    parameter int    LOG2_NMIN = hrs_pkg::MIN_LOG2N,
    parameter int    SIZE_W    = 2,
    parameter string POINT     = "stage"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              be_en,
    input logic              tag_valid,
    input logic              tag_first,
    input logic [SIZE_W-1:0] tag_size
);

  import hrs_pkg::*;

  logic [ SIZE_W-1:0] block_size_q;
  logic [LOG2_NMAX:0] count_q;
  logic [LOG2_NMAX:0] block_length;

  assign block_length = (LOG2_NMAX + 1)'(1 << (LOG2_NMIN + int'(block_size_q)));

  // Samples of the open block, zero when none is open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_size_q <= '0;
      count_q      <= '0;
    end else if (be_en && tag_valid) begin
      if (tag_first) begin
        block_size_q <= tag_size;
        count_q      <= (LOG2_NMAX + 1)'(1);
      end else begin
        count_q <= (count_q + 1'b1 == block_length) ? '0 : count_q + 1'b1;
      end
    end
  end

  tag_size_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && tag_valid && !tag_first |-> tag_size == block_size_q)
  else
    $error(
        "%m: %s sample of size code %0d inside a block of size code %0d",
        POINT,
        tag_size,
        block_size_q
    );

  tag_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && tag_valid |-> tag_first == (count_q == '0))
  else $error("%m: %s first flag out of place at sample %0d", POINT, count_q);

  tag_contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n) be_en && count_q != '0 |-> tag_valid)
  else $error("%m: %s bubble at sample %0d of a block", POINT, count_q);

  tag_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && tag_valid && tag_first |-> LOG2_NMIN + int'(tag_size) <= LOG2_NMAX)
  else $error("%m: %s size code %0d beyond 2^%0d", POINT, tag_size, LOG2_NMAX);

endmodule
