// ----------------------------------------------------------------------------
// hrs_compensate_checker.sv : compensator block and range assertions
// ----------------------------------------------------------------------------

module hrs_compensate_checker
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter int W_DATA    = 22,
    parameter bit NORMALIZE = 1'b0
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      be_en,
    input logic          [N_SLOTS-1:0][FIT_ID_W-1:0] slot_fit_id,
    input logic                                      comp_in_valid,
    // verilator lint_off UNUSEDSIGNAL
    // A normalizing instance has no range rule on its raw input.
    input logic          [N_LANES-1:0][2*W_DATA-1:0] comp_in_data,
    // verilator lint_on UNUSEDSIGNAL
    input hrs_block_sb_t                             comp_in_sb,
    input logic                                      comp_out_valid,
    input logic          [N_LANES-1:0][  2*W_BE-1:0] comp_out_data,
    input hrs_block_sb_t                             comp_out_sb
);

  // ==========================================================================
  // Blocks
  // ==========================================================================

  hrs_block_checker u_in_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .be_en(be_en),
      .valid(comp_in_valid),
      .sb   (comp_in_sb)
  );

  hrs_block_checker u_out_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .be_en(be_en),
      .valid(comp_out_valid),
      .sb   (comp_out_sb)
  );

  // The coefficients read for a block are those of the block's own fit
  block_fit_id_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && comp_in_valid |-> slot_fit_id[comp_in_sb.slot] == comp_in_sb.fit_id)
  else
    $error(
        "%m: block of fit %0d reads slot %0d, which holds fit %0d",
        comp_in_sb.fit_id,
        comp_in_sb.slot,
        slot_fit_id[comp_in_sb.slot]
    );

  log2n_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && comp_in_valid |-> comp_in_sb.log2n >= LOG2N_W'(MIN_LOG2N)
      && comp_in_sb.log2n <= LOG2N_W'(MAX_LOG2N))
  else $error("%m: log2n %0d out of range", comp_in_sb.log2n);

  // ==========================================================================
  // Ranges
  // ==========================================================================

  localparam int NORM_PEAK = 2 ** W_MANT;
  localparam int ROT_PEAK = 2 ** (W_BE - 1) - 1;

  // Normalized input keeps the rotation inside 21 bits of magnitude
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    for (genvar part = 0; part < 2; part++) begin : g_part
      logic signed [31:0] out_value;

      assign out_value = 32'($signed(comp_out_data[lane][part*W_BE+:W_BE]));

      if (!NORMALIZE) begin : g_input
        logic signed [31:0] in_value;

        assign in_value = 32'($signed(comp_in_data[lane][part*W_DATA+:W_DATA]));

        input_normalized_a :
        assert property (@(posedge clk) disable iff (!rst_n)
            be_en && comp_in_valid |-> in_value >= -NORM_PEAK && in_value <= NORM_PEAK)
        else $error("%m: input %0d above 2^20", in_value);
      end

      output_magnitude_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          be_en && comp_out_valid |-> out_value >= -ROT_PEAK && out_value <= ROT_PEAK)
      else $error("%m: rotation output %0d beyond 21 bits of magnitude", out_value);
    end
  end

  if (NORMALIZE) begin : g_exponent
    chirp_exponent_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        be_en && comp_in_valid |-> comp_in_sb.exponent >= -W_EXP'(20)
        && comp_in_sb.exponent <= -W_EXP'(3))
    else $error("%m: chirp exponent %0d outside -20 to -3", comp_in_sb.exponent);
  end

endmodule

bind hrs_compensate hrs_compensate_checker #(
    .N_LANES  (N_LANES),
    .W_DATA   (W_IN),
    .NORMALIZE(NORMALIZE)
) compensate_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .be_en         (be_en),
    .slot_fit_id   (slot_fit_id),
    .comp_in_valid (comp_in_valid),
    .comp_in_data  (comp_in_data),
    .comp_in_sb    (comp_in_sb),
    .comp_out_valid(comp_out_valid),
    .comp_out_data (comp_out_data),
    .comp_out_sb   (comp_out_sb)
);
