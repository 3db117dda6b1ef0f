// ----------------------------------------------------------------------------
// hrs_fft_round.sv : fixed mode output rounding and saturation
// ----------------------------------------------------------------------------

module hrs_fft_round #(
    parameter int N_LANES = 2,
    parameter int WIDTH   = 41,
    parameter int W_OUT   = 32,
    parameter int SHIFT   = 8,
    parameter int SIZE_W  = 2
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               be_en,
    input  logic                               round_in_valid,
    input  logic                               round_in_first,
    input  logic                               round_in_last,
    input  logic [ SIZE_W-1:0]                 round_in_size,
    input  logic [N_LANES-1:0][1:0][WIDTH-1:0] round_in_data,
    output logic                               round_out_valid,
    output logic                               round_out_first,
    output logic                               round_out_last,
    output logic [ SIZE_W-1:0]                 round_out_size,
    output logic [N_LANES-1:0][1:0][W_OUT-1:0] round_out_data
);

  localparam int TAG_W = SIZE_W + 3;
  localparam int W_SUM = WIDTH + 1;
  localparam int W_SHIFTED = W_SUM - SHIFT;
  localparam logic signed [W_SHIFTED-1:0] OUT_MAX = W_SHIFTED'((64'sd1 <<< (W_OUT - 1)) - 64'sd1);
  localparam logic signed [W_SHIFTED-1:0] OUT_MIN = -OUT_MAX;

  logic signed [N_LANES-1:0][1:0][W_SUM-1:0] sum_s1;

  // ==========================================================================
  // Stage 1, add the rounding half
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (be_en) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        for (int c = 0; c < 2; c++) begin
          sum_s1[lane][c] <= W_SUM'(signed'(round_in_data[lane][c])) + W_SUM'(1 << (SHIFT - 1));
        end
      end
    end
  end

  // ==========================================================================
  // Stage 2, drop the fraction and saturate symmetrically
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (be_en) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        for (int c = 0; c < 2; c++) begin
          logic signed [W_SHIFTED-1:0] shifted;
          shifted = W_SHIFTED'(signed'(sum_s1[lane][c]) >>> SHIFT);
          if (shifted > OUT_MAX) begin
            round_out_data[lane][c] <= W_OUT'(OUT_MAX);
          end else if (shifted < OUT_MIN) begin
            round_out_data[lane][c] <= W_OUT'(OUT_MIN);
          end else begin
            round_out_data[lane][c] <= W_OUT'(shifted);
          end
        end
      end
    end
  end

  hrs_fft_tag_delay #(
      .DELAY(2),
      .WIDTH(TAG_W)
  ) u_tag (
      .clk    (clk),
      .rst_n  (rst_n),
      .be_en  (be_en),
      .tag_in ({round_in_size, round_in_last, round_in_first, round_in_valid}),
      .tag_out({round_out_size, round_out_last, round_out_first, round_out_valid})
  );

  // Elaboration checks
  if (SHIFT < 1 || W_SHIFTED < W_OUT) begin : g_bad_shift
    $error("hrs_fft_round: SHIFT must be at least 1 and leave W_OUT bits");
  end

endmodule
