// ----------------------------------------------------------------------------
// hrs_fft_peak.sv : block peak and normalization shift
// ----------------------------------------------------------------------------

module hrs_fft_peak #(
    parameter int N_LANES = 2,
    parameter int WIDTH   = 33,
    parameter int W_MANT  = 20,
    parameter int W_SHIFT = 8
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      be_en,
    input  logic                                      peak_in_valid,
    input  logic                                      peak_in_first,
    input  logic                                      peak_in_last,
    input  logic                                      peak_in_bank,
    input  logic        [N_LANES-1:0][1:0][WIDTH-1:0] peak_in_data,
    output logic                                      peak_done,
    output logic                                      peak_bank,
    output logic signed [W_SHIFT-1:0]                 peak_shift
);

  localparam int N_COMP = 2 * N_LANES;
  localparam int LEVELS = $clog2(N_COMP);
  localparam int BITLEN_W = $clog2(WIDTH + 1);

  // Tags for each pipeline step: abs, tree levels
  logic [    LEVELS:0] valid_q;
  logic [    LEVELS:0] first_q;
  logic [    LEVELS:0] last_q;
  logic [    LEVELS:0] bank_q;
  logic [   WIDTH-1:0] level_q     [LEVELS+1][N_COMP];
  logic [   WIDTH-1:0] peak_q;
  logic                peak_last_q;
  logic                peak_bank_q;
  logic [BITLEN_W-1:0] peak_bitlen;

  // ==========================================================================
  // Magnitudes
  // ==========================================================================

  // The most negative code has no positive twin but still fits unsigned
  always_ff @(posedge clk) begin
    if (be_en) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        for (int c = 0; c < 2; c++) begin
          level_q[0][2*lane+c] <= peak_in_data[lane][c][WIDTH-1] ?
              WIDTH'(-signed'(peak_in_data[lane][c])) : peak_in_data[lane][c];
        end
      end
    end
  end

  // ==========================================================================
  // Maximum tree, one level per advance
  // ==========================================================================

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    always_ff @(posedge clk) begin
      if (be_en) begin
        for (int j = 0; j < (N_COMP >> level); j++) begin
          level_q[level][j] <= level_q[level-1][2*j] > level_q[level-1][2*j+1] ?
              level_q[level-1][2*j] : level_q[level-1][2*j+1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
      bank_q  <= '0;
    end else if (be_en) begin
      valid_q <= {valid_q[LEVELS-1:0], peak_in_valid};
      first_q <= {first_q[LEVELS-1:0], peak_in_first};
      last_q  <= {last_q[LEVELS-1:0], peak_in_last};
      bank_q  <= {bank_q[LEVELS-1:0], peak_in_bank};
    end
  end

  // ==========================================================================
  // Block peak
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (be_en && valid_q[LEVELS]) begin
      if (first_q[LEVELS] || level_q[LEVELS][0] > peak_q) begin
        peak_q <= level_q[LEVELS][0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_last_q <= 1'b0;
      peak_bank_q <= 1'b0;
    end else if (be_en) begin
      peak_last_q <= valid_q[LEVELS] && last_q[LEVELS];
      peak_bank_q <= bank_q[LEVELS];
    end
  end

  // ==========================================================================
  // Shift r = bitlen(peak) - W_MANT, zero for an all-zero block
  // ==========================================================================

  always_comb begin
    peak_bitlen = '0;
    for (int b = 0; b < WIDTH; b++) begin
      if (peak_q[b]) begin
        peak_bitlen = BITLEN_W'(b + 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_done  <= 1'b0;
      peak_bank  <= 1'b0;
      peak_shift <= '0;
    end else if (be_en) begin
      peak_done <= peak_last_q;
      if (peak_last_q) begin
        peak_bank  <= peak_bank_q;
        peak_shift <= (peak_bitlen == '0) ? '0 : W_SHIFT'(int'(peak_bitlen) - W_MANT);
      end
    end
  end

endmodule
