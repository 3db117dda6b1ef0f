// ----------------------------------------------------------------------------
// hrs_est_mult.sv : two-stage signed multiplier for the estimator
// ----------------------------------------------------------------------------

module hrs_est_mult #(
    parameter int A_W = 32,
    parameter int B_W = 18
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      mult_en,
    input  logic signed [    A_W-1:0] mult_a,
    input  logic signed [    B_W-1:0] mult_b,
    output logic signed [A_W+B_W-1:0] mult_product
);

  localparam int LOW_W = 16;
  localparam int HIGH_W = A_W - LOW_W;
  localparam int PART_W = B_W + LOW_W + 1;

  if (A_W <= LOW_W) begin : g_bad_width
    $error("hrs_est_mult: A_W %0d must exceed %0d", A_W, LOW_W);
  end

  // ==========================================================================
  // Stage 1: partial products of the two halves of a
  // ==========================================================================

  logic signed [HIGH_W-1:0] a_high;
  logic signed [   LOW_W:0] a_low;
  logic signed [PART_W-1:0] high_part_s1;
  logic signed [PART_W-1:0] low_part_s1;

  assign a_high = mult_a[A_W-1:LOW_W];
  assign a_low  = {1'b0, mult_a[LOW_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_part_s1 <= '0;
      low_part_s1  <= '0;
    end else if (mult_en) begin
      high_part_s1 <= PART_W'(a_high) * PART_W'(mult_b);
      low_part_s1  <= PART_W'(a_low) * PART_W'(mult_b);
    end
  end

  // ==========================================================================
  // Stage 2: one add
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_product <= '0;
    end else if (mult_en) begin
      mult_product <= ((A_W + B_W)'(high_part_s1) <<< LOW_W) + (A_W + B_W)'(low_part_s1);
    end
  end

endmodule
