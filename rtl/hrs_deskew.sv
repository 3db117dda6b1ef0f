// ----------------------------------------------------------------------------
// hrs_deskew.sv : quadratic phase deskew of range bins
// ----------------------------------------------------------------------------

module hrs_deskew
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter int LOG2_NMAX = 11
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    be_en,
    input  logic signed   [N_SLOTS-1:0][W_CURV-1:0] slot_curvature,
    input  logic                                    dsk_in_valid,
    input  logic          [N_LANES-1:0][2*W_BE-1:0] dsk_in_data,
    input  hrs_block_sb_t                           dsk_in_sb,
    output logic                                    dsk_out_valid,
    output logic          [N_LANES-1:0][2*W_BE-1:0] dsk_out_data,
    output hrs_block_sb_t                           dsk_out_sb
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int F_DSK = 16 + 2 * LOG2_NMAX;
  localparam int W_INDEX = LOG2_NMAX + 1;
  localparam int PHASE_LSB = F_DSK - W_PHASE;

  logic accept;

  assign accept = be_en && dsk_in_valid;

  // ==========================================================================
  // Block constants
  // ==========================================================================

  logic [F_DSK-1:0] curvature_in;
  logic [F_DSK-1:0] unit_step_in;

  assign curvature_in = F_DSK'($signed(slot_curvature[dsk_in_sb.slot]));

  // u = D / N^2 in 2^-F_DSK turns
  always_comb begin
    unit_step_in = curvature_in;
    for (int n = MIN_LOG2N; n < LOG2_NMAX; n++) begin
      if (dsk_in_sb.log2n == LOG2N_W'(n)) begin
        unit_step_in = curvature_in << (2 * (LOG2_NMAX - n));
      end
    end
  end

  logic [LOG2N_W-1:0] block_log2n;
  logic [W_INDEX-1:0] block_half;
  logic [  F_DSK-1:0] block_curvature;
  logic [  F_DSK-1:0] block_unit_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_log2n <= LOG2N_W'(LOG2_NMAX);
      block_half  <= W_INDEX'(2 ** (LOG2_NMAX - 1));
    end else if (accept && dsk_in_sb.first) begin
      block_log2n <= dsk_in_sb.log2n;
      block_half  <= W_INDEX'(1) << (dsk_in_sb.log2n - LOG2N_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (accept && dsk_in_sb.first) begin
      block_curvature <= curvature_in;
      block_unit_step <= unit_step_in;
    end
  end

  // Restart values at N/2. The step -(N-1)u is formed as u - N u on every
  // enabled cycle, so it settles long before bin N/2 arrives.
  logic [F_DSK-1:0] half_phase;
  logic [F_DSK-1:0] block_span;
  logic [F_DSK-1:0] half_step;

  assign half_phase = block_curvature << (2 * LOG2_NMAX - 2);

  always_comb begin
    block_span = block_curvature << LOG2_NMAX;
    for (int n = MIN_LOG2N; n < LOG2_NMAX; n++) begin
      if (block_log2n == LOG2N_W'(n)) begin
        block_span = block_curvature << (2 * LOG2_NMAX - n);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      half_step <= block_unit_step - block_span;
    end
  end

  // ==========================================================================
  // Bin phase
  // ==========================================================================

  logic [W_INDEX-1:0] bin_index;
  logic               bin_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_index <= '0;
    end else if (accept) begin
      bin_index <= dsk_in_sb.first ? W_INDEX'(1) : bin_index + W_INDEX'(1);
    end
  end

  assign bin_half = !dsk_in_sb.first && bin_index == block_half;

  logic [F_DSK-1:0] bin_phase_s1;
  logic [F_DSK-1:0] bin_step;

  always_ff @(posedge clk) begin
    if (accept) begin
      if (dsk_in_sb.first) begin
        bin_phase_s1 <= '0;
        bin_step <= unit_step_in;
      end else if (bin_half) begin
        bin_phase_s1 <= half_phase;
        bin_step <= half_step;
      end else begin
        bin_phase_s1 <= bin_phase_s1 + bin_step;
        bin_step <= bin_step + (block_unit_step << 1);
      end
    end
  end

  // ==========================================================================
  // Rotation
  // ==========================================================================

  hrs_phase_rotate #(
      .N_LANES   (N_LANES),
      .W_PHASE_IN(F_DSK),
      .PHASE_LSB (PHASE_LSB),
      .POSITIVE  (1'b0)
  ) u_phase_rotate (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_en         (be_en),
      .pr_in_valid   (dsk_in_valid),
      .pr_in_data    (dsk_in_data),
      .pr_in_sb      (dsk_in_sb),
      .pr_in_phase_s1(bin_phase_s1),
      .pr_out_valid  (dsk_out_valid),
      .pr_out_data   (dsk_out_data),
      .pr_out_sb     (dsk_out_sb)
  );

endmodule
