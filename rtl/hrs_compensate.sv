// ----------------------------------------------------------------------------
// hrs_compensate.sv : phase error compensator, steps 1 and 3
// ----------------------------------------------------------------------------

module hrs_compensate
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    // verilator lint_off VARHIDDEN
    // The port contract names this parameter W_IN, which shadows the
    // package width of the raw transceiver samples.
    parameter int W_IN      = 22,
    // verilator lint_on VARHIDDEN
    parameter bit STEP3     = 1'b0,
    parameter bit NORMALIZE = 1'b0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      be_en,
    input  hrs_coef_t     [N_SLOTS-1:0]               slot_coef,
    // verilator lint_off UNUSEDSIGNAL
    // Read only by the bound checker, which matches it to the block's fit
    input  logic          [N_SLOTS-1:0][FIT_ID_W-1:0] slot_fit_id,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                      comp_in_valid,
    input  logic          [N_LANES-1:0][  2*W_IN-1:0] comp_in_data,
    input  hrs_block_sb_t                             comp_in_sb,
    output logic                                      comp_out_valid,
    output logic          [N_LANES-1:0][  2*W_BE-1:0] comp_out_data,
    output hrs_block_sb_t                             comp_out_sb
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  // Only the low 40 bits of d_0 matter modulo one turn
  localparam int PHASE_LSB = FD_FRAC[0] - W_PHASE;

  localparam int W_SHIFT = 5;
  localparam int W_SHIFTED = W_IN + 2 ** W_SHIFT - 1;
  localparam int W_MAG = 21;
  localparam logic signed [W_SHIFTED-1:0] MAG_MAX = W_SHIFTED'(2 ** (W_MAG - 1) - 1);

  if (NORMALIZE == 1'b0 && W_IN != W_BE) begin : g_width_check
    $error("hrs_compensate: W_IN must be %0d without normalization", W_BE);
  end

  logic accept;

  assign accept = be_en && comp_in_valid;

  // ==========================================================================
  // Phase synthesizer
  // ==========================================================================

  // Each register d_j is kept as (high + carry) * 2^24 + low, where the
  // carry (0 to 3) sits in the two upper bits of the low word and is added
  // into high one advance later. Both parts advance from the old state alone,
  // so no sum in the loop is wider than 26 bits.
  localparam int FD_SPLIT = 24;
  localparam int FD_HIGH_W = W_FD - FD_SPLIT;
  localparam int FD_LOW_W = FD_SPLIT + 2;

  typedef struct packed {
    logic signed [FD_HIGH_W-1:0] high;
    logic [FD_LOW_W-1:0]         low;
  } fd_state_t;

  // The shift of an order is 3 to 11, below the split, so d >>> k is the
  // word {high, low} shifted by k plus the carry shifted by k, which lands
  // below the split. The fill takes the sign of high + carry, which is
  // negative also when the carry makes high wrap past its largest value.
  function automatic logic [W_FD-1:0] fd_shifted(input fd_state_t upper, input int shift);
    logic [1:0] carry;
    logic       sign;
    carry = upper.low[FD_LOW_W-1:FD_SPLIT];
    sign  = upper.high[FD_HIGH_W-1] || ((&upper.high[FD_HIGH_W-2:2]) &&
        ({1'b0, upper.high[1:0]} + {1'b0, carry} >= 3'd4));
    return W_FD'($signed({sign, upper.high, upper.low[FD_SPLIT-1:0]}) >>> shift);
  endfunction

  function automatic logic [FD_LOW_W-1:0] fd_carry(input logic [1:0] carry, input int shift);
    return FD_LOW_W'(carry) << (FD_SPLIT - shift);
  endfunction

  hrs_coef_t                  coef_in;
  fd_state_t                  diff_s1     [  N_FD];
  fd_state_t                  diff_step   [N_FD-1];
  logic        [    W_FD-1:0] step_shifted[N_FD-1];
  logic        [FD_LOW_W-1:0] step_carry  [N_FD-1];
  logic        [ LOG2N_W-1:0] block_log2n;
  logic signed [    W_FD-1:0] phase_s1;

  assign coef_in = slot_coef[comp_in_sb.slot];

  // The shift of each order depends on log2n, which is held per block so
  // that the select comes from a register.
  always_comb begin
    for (int j = 0; j < N_FD - 1; j++) begin
      step_shifted[j] = fd_shifted(diff_s1[j+1], MAX_LOG2N + FD_FRAC[j+1] - FD_FRAC[j]);
      step_carry[j] =
          fd_carry(diff_s1[j+1].low[FD_LOW_W-1:FD_SPLIT], MAX_LOG2N + FD_FRAC[j+1] - FD_FRAC[j]);
      for (int n = MIN_LOG2N; n < MAX_LOG2N; n++) begin
        if (block_log2n == LOG2N_W'(n)) begin
          step_shifted[j] = fd_shifted(diff_s1[j+1], n + FD_FRAC[j+1] - FD_FRAC[j]);
          step_carry[j] =
              fd_carry(diff_s1[j+1].low[FD_LOW_W-1:FD_SPLIT], n + FD_FRAC[j+1] - FD_FRAC[j]);
        end
      end
      diff_step[j].high = diff_s1[j].high + FD_HIGH_W'(diff_s1[j].low[FD_LOW_W-1:FD_SPLIT]) +
          step_shifted[j][W_FD-1:FD_SPLIT];
      diff_step[j].low = FD_LOW_W'(diff_s1[j].low[FD_SPLIT-1:0]) +
          FD_LOW_W'(step_shifted[j][FD_SPLIT-1:0]) + step_carry[j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_log2n <= LOG2N_W'(MAX_LOG2N);
    end else if (accept && comp_in_sb.first) begin
      block_log2n <= comp_in_sb.log2n;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      for (int j = 0; j < N_FD; j++) begin
        if (comp_in_sb.first) begin
          diff_s1[j].high <= coef_in[j][W_FD-1:FD_SPLIT];
          diff_s1[j].low  <= FD_LOW_W'(coef_in[j][FD_SPLIT-1:0]);
        end else if (j < N_FD - 1) begin
          diff_s1[j] <= diff_step[j];
        end
      end
    end
  end

  // Phase of the sample, with the carry of d_0 added in
  assign phase_s1 = {
    diff_s1[0].high + FD_HIGH_W'(diff_s1[0].low[FD_LOW_W-1:FD_SPLIT]), diff_s1[0].low[FD_SPLIT-1:0]
  };

  // ==========================================================================
  // Normalization
  // ==========================================================================

  logic [N_LANES-1:0][2*W_BE-1:0] rotate_in_data;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    if (NORMALIZE) begin : g_normalize
      // verilator lint_off UNUSEDSIGNAL
      // A chirp exponent lies in -20 to -3, so the upper bits are sign.
      logic signed [    W_EXP-1:0] neg_exponent;
      // verilator lint_on UNUSEDSIGNAL
      logic        [  W_SHIFT-1:0] norm_shift;
      logic signed [     W_IN-1:0] in_part      [2];
      logic signed [W_SHIFTED-1:0] part_shifted [2];
      logic signed [     W_BE-1:0] part_norm    [2];

      assign neg_exponent = -comp_in_sb.exponent;
      assign norm_shift   = neg_exponent[W_SHIFT-1:0];
      assign in_part[0]   = comp_in_data[lane][W_IN-1:0];
      assign in_part[1]   = comp_in_data[lane][2*W_IN-1:W_IN];

      for (genvar part = 0; part < 2; part++) begin : g_part
        assign part_shifted[part] = W_SHIFTED'(in_part[part]) <<< norm_shift;
        assign part_norm[part] = part_shifted[part] > MAG_MAX ? W_BE'(MAG_MAX)
            : part_shifted[part] < -MAG_MAX ? W_BE'(-MAG_MAX) : W_BE'(part_shifted[part]);
      end

      assign rotate_in_data[lane] = {part_norm[1], part_norm[0]};
    end else begin : g_pass
      assign rotate_in_data[lane] = comp_in_data[lane];
    end
  end

  // ==========================================================================
  // Rotation
  // ==========================================================================

  hrs_phase_rotate #(
      .N_LANES   (N_LANES),
      .W_PHASE_IN(W_FD),
      .PHASE_LSB (PHASE_LSB),
      .POSITIVE  (STEP3)
  ) u_phase_rotate (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_en         (be_en),
      .pr_in_valid   (comp_in_valid),
      .pr_in_data    (rotate_in_data),
      .pr_in_sb      (comp_in_sb),
      .pr_in_phase_s1(phase_s1),
      .pr_out_valid  (comp_out_valid),
      .pr_out_data   (comp_out_data),
      .pr_out_sb     (comp_out_sb)
  );

endmodule
