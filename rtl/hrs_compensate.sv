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

  hrs_coef_t                 coef_in;
  logic signed [   W_FD-1:0] diff_s1     [  N_FD];
  logic signed [   W_FD-1:0] diff_step   [N_FD-1];
  logic        [LOG2N_W-1:0] block_log2n;

  assign coef_in = slot_coef[comp_in_sb.slot];

  // The shift of each order depends on log2n, which is held per block so
  // that the select comes from a register.
  always_comb begin
    for (int j = 0; j < N_FD - 1; j++) begin
      diff_step[j] = diff_s1[j+1] >>> (MAX_LOG2N + FD_FRAC[j+1] - FD_FRAC[j]);
      for (int n = MIN_LOG2N; n < MAX_LOG2N; n++) begin
        if (block_log2n == LOG2N_W'(n)) begin
          diff_step[j] = diff_s1[j+1] >>> (n + FD_FRAC[j+1] - FD_FRAC[j]);
        end
      end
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
          diff_s1[j] <= $signed(coef_in[j]);
        end else if (j < N_FD - 1) begin
          diff_s1[j] <= diff_s1[j] + diff_step[j];
        end
      end
    end
  end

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
      .pr_in_phase_s1(diff_s1[0]),
      .pr_out_valid  (comp_out_valid),
      .pr_out_data   (comp_out_data),
      .pr_out_sb     (comp_out_sb)
  );

endmodule
