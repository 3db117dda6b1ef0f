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
  // Pipeline layout
  // ==========================================================================

  localparam int SINCOS_LATENCY = 20;
  localparam int ROTATE_LATENCY = 3;

  // s1: bin phase register, s2: sincos phase
  localparam int PHASE_STAGE = 2;
  localparam int TRIG_STAGE = PHASE_STAGE + SINCOS_LATENCY;
  localparam int OUT_STAGE = TRIG_STAGE + ROTATE_LATENCY;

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

  logic [W_PHASE-1:0] phase_s2;

  always_ff @(posedge clk) begin
    if (be_en) begin
      phase_s2 <= bin_phase_s1[PHASE_LSB+:W_PHASE] + W_PHASE'(bin_phase_s1[PHASE_LSB-1]);
    end
  end

  hrs_trig_t trig;

  hrs_sincos #(
      .LATENCY(SINCOS_LATENCY)
  ) u_sincos (
      .clk            (clk),
      .rst_n          (rst_n),
      .en             (be_en),
      .sincos_in_phase(phase_s2),
      .sincos_out_trig(trig)
  );

  // ==========================================================================
  // Control pipeline
  // ==========================================================================

  logic          valid_s[1:OUT_STAGE];
  hrs_block_sb_t sb_s   [1:OUT_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= OUT_STAGE; k++) begin
        valid_s[k] <= 1'b0;
      end
    end else if (be_en) begin
      valid_s[1] <= dsk_in_valid;
      for (int k = 2; k <= OUT_STAGE; k++) begin
        valid_s[k] <= valid_s[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      sb_s[1] <= dsk_in_sb;
      for (int k = 2; k <= OUT_STAGE; k++) begin
        sb_s[k] <= sb_s[k-1];
      end
    end
  end

  assign dsk_out_valid = valid_s[OUT_STAGE];
  assign dsk_out_sb = sb_s[OUT_STAGE];

  // ==========================================================================
  // Lanes
  // ==========================================================================

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    logic [2*W_BE-1:0] lane_data_s[1:TRIG_STAGE];

    always_ff @(posedge clk) begin
      if (be_en) begin
        lane_data_s[1] <= dsk_in_data[lane];
        for (int k = 2; k <= TRIG_STAGE; k++) begin
          lane_data_s[k] <= lane_data_s[k-1];
        end
      end
    end

    hrs_rotate #(
        .W       (W_BE),
        .POSITIVE(1'b0),
        .LATENCY (ROTATE_LATENCY)
    ) u_rotate (
        .clk         (clk),
        .rst_n       (rst_n),
        .en          (be_en),
        .rot_in_data (lane_data_s[TRIG_STAGE]),
        .rot_in_trig (trig),
        .rot_out_data(dsk_out_data[lane])
    );
  end

endmodule
