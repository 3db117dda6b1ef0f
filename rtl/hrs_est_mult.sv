// ----------------------------------------------------------------------------
// hrs_est_mult.sv : three-stage signed multiplier for the estimator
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
  localparam int B_LOW_W = B_W / 2;
  localparam int B_HIGH_W = B_W - B_LOW_W;
  localparam int A_PART_W = HIGH_W > LOW_W + 1 ? HIGH_W : LOW_W + 1;
  localparam int B_PART_W = B_HIGH_W > B_LOW_W + 1 ? B_HIGH_W : B_LOW_W + 1;
  localparam int QUARTER_W = A_PART_W + B_PART_W;
  localparam int PART_W = B_W + LOW_W + 1;

  if (A_W <= LOW_W || B_W < 2) begin : g_bad_width
    $error("hrs_est_mult: A_W %0d must exceed %0d and B_W %0d be at least 2", A_W, LOW_W, B_W);
  end

  // ==========================================================================
  // Stage 1: four quarter products
  // ==========================================================================

  // Halves of a and b, the low halves zero-extended
  logic signed [  HIGH_W-1:0] a_high;
  logic signed [     LOW_W:0] a_low;
  logic signed [B_HIGH_W-1:0] b_high;
  logic signed [   B_LOW_W:0] b_low;

  assign a_high = mult_a[A_W-1:LOW_W];
  assign a_low  = {1'b0, mult_a[LOW_W-1:0]};
  assign b_high = mult_b[B_W-1:B_LOW_W];
  assign b_low  = {1'b0, mult_b[B_LOW_W-1:0]};

  // Operands sign-extended by replication rather than by a size cast
  logic signed [QUARTER_W-1:0] a_high_wide;
  logic signed [QUARTER_W-1:0] a_low_wide;
  logic signed [QUARTER_W-1:0] b_high_wide;
  logic signed [QUARTER_W-1:0] b_low_wide;

  assign a_high_wide = {{(QUARTER_W - HIGH_W) {a_high[HIGH_W-1]}}, a_high};
  assign a_low_wide  = {{(QUARTER_W - LOW_W - 1) {1'b0}}, a_low};
  assign b_high_wide = {{(QUARTER_W - B_HIGH_W) {b_high[B_HIGH_W-1]}}, b_high};
  assign b_low_wide  = {{(QUARTER_W - B_LOW_W - 1) {1'b0}}, b_low};

  logic signed [QUARTER_W-1:0] high_high_s1;
  logic signed [QUARTER_W-1:0] high_low_s1;
  logic signed [QUARTER_W-1:0] low_high_s1;
  logic signed [QUARTER_W-1:0] low_low_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_high_s1 <= '0;
      high_low_s1  <= '0;
      low_high_s1  <= '0;
      low_low_s1   <= '0;
    end else if (mult_en) begin
      high_high_s1 <= a_high_wide * b_high_wide;
      high_low_s1  <= a_high_wide * b_low_wide;
      low_high_s1  <= a_low_wide * b_high_wide;
      low_low_s1   <= a_low_wide * b_low_wide;
    end
  end

  // ==========================================================================
  // Stage 2: products of the two halves of a
  // ==========================================================================

  logic signed [PART_W-1:0] high_high_wide;
  logic signed [PART_W-1:0] high_low_wide;
  logic signed [PART_W-1:0] low_high_wide;
  logic signed [PART_W-1:0] low_low_wide;
  logic signed [PART_W-1:0] high_part_s2;
  logic signed [PART_W-1:0] low_part_s2;

  assign high_high_wide = {{(PART_W - QUARTER_W) {high_high_s1[QUARTER_W-1]}}, high_high_s1};
  assign high_low_wide  = {{(PART_W - QUARTER_W) {high_low_s1[QUARTER_W-1]}}, high_low_s1};
  assign low_high_wide  = {{(PART_W - QUARTER_W) {low_high_s1[QUARTER_W-1]}}, low_high_s1};
  assign low_low_wide   = {{(PART_W - QUARTER_W) {low_low_s1[QUARTER_W-1]}}, low_low_s1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_part_s2 <= '0;
      low_part_s2  <= '0;
    end else if (mult_en) begin
      high_part_s2 <= (high_high_wide <<< B_LOW_W) + high_low_wide;
      low_part_s2  <= (low_high_wide <<< B_LOW_W) + low_low_wide;
    end
  end

  // ==========================================================================
  // Stage 3: one add
  // ==========================================================================

  logic signed [A_W+B_W-1:0] high_part_wide;
  logic signed [A_W+B_W-1:0] low_part_wide;

  assign high_part_wide = {{(A_W + B_W - PART_W) {high_part_s2[PART_W-1]}}, high_part_s2};
  assign low_part_wide  = {{(A_W + B_W - PART_W) {low_part_s2[PART_W-1]}}, low_part_s2};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_product <= '0;
    end else if (mult_en) begin
      mult_product <= (high_part_wide <<< LOW_W) + low_part_wide;
    end
  end

endmodule
