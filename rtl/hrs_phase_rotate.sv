// ----------------------------------------------------------------------------
// hrs_phase_rotate.sv : rotation of every lane by one phase
// ----------------------------------------------------------------------------

module hrs_phase_rotate
  import hrs_pkg::*;
#(
    parameter int N_LANES    = 2,
    parameter int W_PHASE_IN = W_FD,
    parameter int PHASE_LSB  = FD_FRAC[0] - W_PHASE,
    parameter bit POSITIVE   = 1'b0
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       be_en,
    input  logic                                       pr_in_valid,
    input  logic          [   N_LANES-1:0][2*W_BE-1:0] pr_in_data,
    input  hrs_block_sb_t                              pr_in_sb,
    // verilator lint_off UNUSEDSIGNAL
    // Bits above the turn wrap away and bits below the rounding bit are
    // dropped, so only W_PHASE + 1 bits of the wide phase are read.
    input  logic          [W_PHASE_IN-1:0]             pr_in_phase_s1,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                       pr_out_valid,
    output logic          [   N_LANES-1:0][2*W_BE-1:0] pr_out_data,
    output hrs_block_sb_t                              pr_out_sb
);

  // ==========================================================================
  // Pipeline layout
  // ==========================================================================

  localparam int SINCOS_LATENCY = 20;
  localparam int ROTATE_LATENCY = 3;

  // s1: wide phase in the user, s2: sincos phase
  localparam int PHASE_STAGE = 2;
  localparam int TRIG_STAGE = PHASE_STAGE + SINCOS_LATENCY;
  localparam int OUT_STAGE = TRIG_STAGE + ROTATE_LATENCY;

  if (PHASE_LSB < 1 || PHASE_LSB + W_PHASE > W_PHASE_IN) begin : g_phase_check
    $error("hrs_phase_rotate: PHASE_LSB %0d does not fit a %0d-bit phase", PHASE_LSB, W_PHASE_IN);
  end

  // ==========================================================================
  // Phase rounding and sincos
  // ==========================================================================

  logic [W_PHASE-1:0] phase_s2;

  always_ff @(posedge clk) begin
    if (be_en) begin
      phase_s2 <= pr_in_phase_s1[PHASE_LSB+:W_PHASE] + W_PHASE'(pr_in_phase_s1[PHASE_LSB-1]);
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
      valid_s[1] <= pr_in_valid;
      for (int k = 2; k <= OUT_STAGE; k++) begin
        valid_s[k] <= valid_s[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      sb_s[1] <= pr_in_sb;
      for (int k = 2; k <= OUT_STAGE; k++) begin
        sb_s[k] <= sb_s[k-1];
      end
    end
  end

  assign pr_out_valid = valid_s[OUT_STAGE];
  assign pr_out_sb = sb_s[OUT_STAGE];

  // ==========================================================================
  // Lanes
  // ==========================================================================

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    logic [2*W_BE-1:0] lane_data_s[1:TRIG_STAGE];

    // Delay to meet the sincos output
    always_ff @(posedge clk) begin
      if (be_en) begin
        lane_data_s[1] <= pr_in_data[lane];
        for (int k = 2; k <= TRIG_STAGE; k++) begin
          lane_data_s[k] <= lane_data_s[k-1];
        end
      end
    end

    hrs_rotate #(
        .W       (W_BE),
        .POSITIVE(POSITIVE),
        .LATENCY (ROTATE_LATENCY)
    ) u_rotate (
        .clk         (clk),
        .rst_n       (rst_n),
        .en          (be_en),
        .rot_in_data (lane_data_s[TRIG_STAGE]),
        .rot_in_trig (trig),
        .rot_out_data(pr_out_data[lane])
    );
  end

endmodule
