// ----------------------------------------------------------------------------
// hrs_fft_normalize.sv : block floating point output shift and rounding
// ----------------------------------------------------------------------------

module hrs_fft_normalize #(
    parameter int N_LANES = 2,
    parameter int WIDTH   = 33,
    parameter int W_OUT   = 22,
    parameter int W_MANT  = 20,
    parameter int W_SHIFT = 8,
    parameter int ALIGN   = 2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      be_en,
    input  logic                                      peak_done,
    input  logic                                      peak_bank,
    input  logic signed [W_SHIFT-1:0]                 peak_shift,
    input  logic                                      norm_in_valid,
    input  logic                                      norm_in_first,
    input  logic                                      norm_in_last,
    input  logic                                      norm_in_bank,
    input  logic        [N_LANES-1:0][1:0][WIDTH-1:0] norm_in_data,
    output logic                                      norm_out_valid,
    output logic                                      norm_out_first,
    output logic                                      norm_out_last,
    output logic signed [W_SHIFT-1:0]                 norm_out_shift,
    output logic        [N_LANES-1:0][1:0][W_OUT-1:0] norm_out_data
);

  // Shift amount r - (1 - W_MANT) is never negative, so one arithmetic right
  // shift of v * 2^W_MANT gives v * 2^(1-r) with one rounding bit kept.
  localparam int W_WIDE = WIDTH + W_MANT;
  localparam int AMOUNT_W = $clog2(W_WIDE);
  localparam int W_HALF = W_OUT + 1;

  logic signed [ W_SHIFT-1:0]                  bank_shift_q[      2];
  logic                                        valid_a     [ALIGN+1];
  logic                                        first_a     [ALIGN+1];
  logic                                        last_a      [ALIGN+1];
  logic                                        bank_a      [ALIGN+1];
  logic        [ N_LANES-1:0][1:0][ WIDTH-1:0] data_a      [ALIGN+1];
  logic signed [ W_SHIFT-1:0]                  shift_now;
  logic        [AMOUNT_W-1:0]                  amount;
  logic                                        valid_s1;
  logic                                        first_s1;
  logic                                        last_s1;
  logic signed [ W_SHIFT-1:0]                  shift_s1;
  logic        [ N_LANES-1:0][1:0][W_HALF-1:0] half_s1;

  // ==========================================================================
  // Shift per bank
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_shift_q[0] <= '0;
      bank_shift_q[1] <= '0;
    end else if (be_en && peak_done) begin
      bank_shift_q[peak_bank] <= peak_shift;
    end
  end

  // ==========================================================================
  // Alignment with the peak result
  // ==========================================================================

  assign valid_a[0] = norm_in_valid;
  assign first_a[0] = norm_in_first;
  assign last_a[0]  = norm_in_last;
  assign bank_a[0]  = norm_in_bank;
  assign data_a[0]  = norm_in_data;

  for (genvar step = 1; step <= ALIGN; step++) begin : g_align
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_a[step] <= 1'b0;
        first_a[step] <= 1'b0;
        last_a[step]  <= 1'b0;
        bank_a[step]  <= 1'b0;
      end else if (be_en) begin
        valid_a[step] <= valid_a[step-1];
        first_a[step] <= first_a[step-1];
        last_a[step]  <= last_a[step-1];
        bank_a[step]  <= bank_a[step-1];
      end
    end

    always_ff @(posedge clk) begin
      if (be_en) begin
        data_a[step] <= data_a[step-1];
      end
    end
  end

  // ==========================================================================
  // Stage 1, shift
  // ==========================================================================

  assign shift_now = bank_shift_q[bank_a[ALIGN]];
  assign amount = AMOUNT_W'(shift_now + W_SHIFT'(W_MANT - 1));

  always_ff @(posedge clk) begin
    if (be_en) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        for (int c = 0; c < 2; c++) begin
          half_s1[lane][c] <= W_HALF'($signed({data_a[ALIGN][lane][c], W_MANT'(0)}) >>> amount);
        end
      end
      shift_s1 <= shift_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else if (be_en) begin
      valid_s1 <= valid_a[ALIGN];
      first_s1 <= first_a[ALIGN];
      last_s1  <= last_a[ALIGN];
    end
  end

  // ==========================================================================
  // Stage 2, round half up
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (be_en) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        for (int c = 0; c < 2; c++) begin
          norm_out_data[lane][c] <= W_OUT'((signed'(half_s1[lane][c]) + signed'(W_HALF'(1))) >>> 1);
        end
      end
      norm_out_shift <= shift_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_out_valid <= 1'b0;
      norm_out_first <= 1'b0;
      norm_out_last  <= 1'b0;
    end else if (be_en) begin
      norm_out_valid <= valid_s1;
      norm_out_first <= first_s1;
      norm_out_last  <= last_s1;
    end
  end

endmodule
