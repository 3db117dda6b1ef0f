// ----------------------------------------------------------------------------
// hrs_est_mult_wide.sv : pipelined 32 x 32 signed multiplier or squarer
// ----------------------------------------------------------------------------

module hrs_est_mult_wide #(
    parameter bit SQUARE = 1'b0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic signed [31:0] mult_a,
    // verilator lint_off UNUSEDSIGNAL
    // A squarer reads a only
    input  logic signed [31:0] mult_b,
    // verilator lint_on UNUSEDSIGNAL
    output logic signed [63:0] mult_product
);

  localparam int HALF_W = 16;
  localparam int WORD_W = 2 * HALF_W;
  localparam int MIDDLE_W = WORD_W + 2;

  // ==========================================================================
  // Half-word products
  // ==========================================================================

  // A square has equal middle products, so it takes twice one of them and
  // is two stages shorter
  logic signed [  HALF_W-1:0] a_high;
  logic signed [    HALF_W:0] a_low;
  logic signed [MIDDLE_W-1:0] middle_sum;
  logic signed [  WORD_W-1:0] high_high_sum;
  logic        [  WORD_W-1:0] low_low_sum;

  assign a_high = mult_a[WORD_W-1:HALF_W];
  assign a_low  = {1'b0, mult_a[HALF_W-1:0]};

  if (SQUARE) begin : g_square

    logic signed [WORD_W-1:0] high_high_s1;
    logic signed [  WORD_W:0] high_low_s1;
    logic        [WORD_W-1:0] low_low_s1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_high_s1 <= '0;
        high_low_s1  <= '0;
        low_low_s1   <= '0;
      end else begin
        high_high_s1 <= a_high * a_high;
        high_low_s1  <= a_high * a_low;
        low_low_s1   <= mult_a[HALF_W-1:0] * mult_a[HALF_W-1:0];
      end
    end

    assign middle_sum    = MIDDLE_W'(high_low_s1) <<< 1;
    assign high_high_sum = high_high_s1;
    assign low_low_sum   = low_low_s1;

  end else begin : g_multiply

    // Each half-word product is formed from two byte products of b, which
    // are joined one stage later. A 17 x 16 product in one stage missed the
    // clock in the whole top.
    localparam int BYTE_W = HALF_W / 2;

    logic signed [       BYTE_W-1:0] b_high_top;
    logic        [       BYTE_W-1:0] b_high_bottom;
    logic        [       BYTE_W-1:0] b_low_top;
    logic        [       BYTE_W-1:0] b_low_bottom;
    logic signed [HALF_W+BYTE_W-1:0] high_top_s1;
    logic signed [  HALF_W+BYTE_W:0] high_bottom_s1;
    logic signed [  HALF_W+BYTE_W:0] high_low_top_s1;
    logic signed [HALF_W+BYTE_W+1:0] high_low_bottom_s1;
    logic signed [HALF_W+BYTE_W+1:0] low_top_s1;
    logic signed [HALF_W+BYTE_W+1:0] low_bottom_s1;
    logic        [HALF_W+BYTE_W-1:0] low_low_top_s1;
    logic        [HALF_W+BYTE_W-1:0] low_low_bottom_s1;
    logic signed [         WORD_W:0] low_high_s2;
    logic signed [       WORD_W-1:0] high_high_s2;
    logic signed [         WORD_W:0] high_low_s2;
    logic        [       WORD_W-1:0] low_low_s2;

    assign b_high_top    = mult_b[WORD_W-1-:BYTE_W];
    assign b_high_bottom = mult_b[HALF_W+BYTE_W-1-:BYTE_W];
    assign b_low_top     = mult_b[HALF_W-1-:BYTE_W];
    assign b_low_bottom  = mult_b[BYTE_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_top_s1        <= '0;
        high_bottom_s1     <= '0;
        high_low_top_s1    <= '0;
        high_low_bottom_s1 <= '0;
        low_top_s1         <= '0;
        low_bottom_s1      <= '0;
        low_low_top_s1     <= '0;
        low_low_bottom_s1  <= '0;
      end else begin
        high_top_s1        <= a_high * b_high_top;
        high_bottom_s1     <= a_high * $signed({1'b0, b_high_bottom});
        high_low_top_s1    <= a_high * $signed({1'b0, b_low_top});
        high_low_bottom_s1 <= a_high * $signed({1'b0, b_low_bottom});
        low_top_s1         <= a_low * b_high_top;
        low_bottom_s1      <= a_low * $signed({1'b0, b_high_bottom});
        low_low_top_s1     <= mult_a[HALF_W-1:0] * b_low_top;
        low_low_bottom_s1  <= mult_a[HALF_W-1:0] * b_low_bottom;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_high_s2 <= '0;
        high_low_s2  <= '0;
        low_high_s2  <= '0;
        low_low_s2   <= '0;
      end else begin
        high_high_s2 <= (WORD_W'(high_top_s1) <<< BYTE_W) + WORD_W'(high_bottom_s1);
        high_low_s2  <= ((WORD_W + 1)'(high_low_top_s1) <<< BYTE_W)
                      + (WORD_W + 1)'(high_low_bottom_s1);
        low_high_s2 <= ((WORD_W + 1)'(low_top_s1) <<< BYTE_W) + (WORD_W + 1)'(low_bottom_s1);
        low_low_s2 <= (WORD_W'(low_low_top_s1) << BYTE_W) + WORD_W'(low_low_bottom_s1);
      end
    end

    // Middle products summed
    logic signed [MIDDLE_W-1:0] middle_s3;
    logic signed [  WORD_W-1:0] high_high_s3;
    logic        [  WORD_W-1:0] low_low_s3;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        middle_s3    <= '0;
        high_high_s3 <= '0;
        low_low_s3   <= '0;
      end else begin
        middle_s3    <= MIDDLE_W'(high_low_s2) + MIDDLE_W'(low_high_s2);
        high_high_s3 <= high_high_s2;
        low_low_s3   <= low_low_s2;
      end
    end

    assign middle_sum    = middle_s3;
    assign high_high_sum = high_high_s3;
    assign low_low_sum   = low_low_s3;

  end

  // ==========================================================================
  // Lower word with its carry, then the carry into the upper word
  // ==========================================================================

  logic [  WORD_W:0] low_word;
  logic [WORD_W-1:0] low_word_q;
  logic              carry_q;
  logic [WORD_W-1:0] high_word_q;

  assign low_word = {1'b0, low_low_sum} + {1'b0, middle_sum[HALF_W-1:0], HALF_W'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_word_q  <= '0;
      carry_q     <= 1'b0;
      high_word_q <= '0;
    end else begin
      low_word_q  <= low_word[WORD_W-1:0];
      carry_q     <= low_word[WORD_W];
      high_word_q <= high_high_sum + WORD_W'(middle_sum >>> HALF_W);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_product <= '0;
    end else begin
      mult_product <= {high_word_q + WORD_W'(carry_q), low_word_q};
    end
  end

endmodule
