// ----------------------------------------------------------------------------
// hrs_deskew_checker.sv : deskew block and range assertions
// ----------------------------------------------------------------------------

module hrs_deskew_checker
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter int LOG2_NMAX = 11
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    be_en,
    input logic                                    dsk_in_valid,
    input logic          [N_LANES-1:0][2*W_BE-1:0] dsk_in_data,
    input hrs_block_sb_t                           dsk_in_sb,
    input logic                                    dsk_out_valid,
    input logic          [N_LANES-1:0][2*W_BE-1:0] dsk_out_data,
    input hrs_block_sb_t                           dsk_out_sb
);

  // ==========================================================================
  // Blocks
  // ==========================================================================

  hrs_block_checker u_in_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .be_en(be_en),
      .valid(dsk_in_valid),
      .sb   (dsk_in_sb)
  );

  hrs_block_checker u_out_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .be_en(be_en),
      .valid(dsk_out_valid),
      .sb   (dsk_out_sb)
  );

  log2n_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && dsk_in_valid |-> dsk_in_sb.log2n >= LOG2N_W'(MIN_LOG2N)
      && dsk_in_sb.log2n <= LOG2N_W'(LOG2_NMAX))
  else $error("%m: log2n %0d out of range", dsk_in_sb.log2n);

  // ==========================================================================
  // Ranges
  // ==========================================================================

  localparam int NORM_PEAK = 2 ** W_MANT;
  localparam int ROT_PEAK = 2 ** (W_BE - 1) - 1;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    for (genvar part = 0; part < 2; part++) begin : g_part
      logic signed [31:0] in_value;
      logic signed [31:0] out_value;

      assign in_value  = 32'($signed(dsk_in_data[lane][part*W_BE+:W_BE]));
      assign out_value = 32'($signed(dsk_out_data[lane][part*W_BE+:W_BE]));

      input_normalized_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          be_en && dsk_in_valid |-> in_value >= -NORM_PEAK && in_value <= NORM_PEAK)
      else $error("%m: input %0d above 2^20", in_value);

      output_magnitude_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          be_en && dsk_out_valid |-> out_value >= -ROT_PEAK && out_value <= ROT_PEAK)
      else $error("%m: rotation output %0d beyond 21 bits of magnitude", out_value);
    end
  end

endmodule

bind hrs_deskew hrs_deskew_checker #(
    .N_LANES  (N_LANES),
    .LOG2_NMAX(LOG2_NMAX)
) deskew_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .be_en        (be_en),
    .dsk_in_valid (dsk_in_valid),
    .dsk_in_data  (dsk_in_data),
    .dsk_in_sb    (dsk_in_sb),
    .dsk_out_valid(dsk_out_valid),
    .dsk_out_data (dsk_out_data),
    .dsk_out_sb   (dsk_out_sb)
);
