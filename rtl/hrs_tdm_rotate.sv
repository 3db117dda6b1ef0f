// ----------------------------------------------------------------------------
// hrs_tdm_rotate.sv : TDM slot phase rotation of Doppler bins
// ----------------------------------------------------------------------------

module hrs_tdm_rotate
  import hrs_pkg::W_PHASE;
  import hrs_pkg::W_TRIG;
  import hrs_pkg::hrs_trig_t;
  import hrs_frame_pkg::*;
#(
    parameter int N_LANES = 2,
    // Input to output in advances. Users pass their own copy of the value
    // so that a change of the structure fails at elaboration.
    parameter int LATENCY = 30
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Only MODE, T and LOG2ND of each copy are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrs_job_run_t [JOB_COPIES-1:0]               job_run,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        cell_dop_en,
    input  logic                                        fft_rotate_valid,
    input  logic         [   N_LANES-1:0][2*W_DOUT-1:0] fft_rotate_data,
    input  hrs_dop_sb_t                                 fft_rotate_sb,
    output logic                                        rotate_cell_valid,
    output logic         [   N_LANES-1:0][2*W_DOUT-1:0] rotate_cell_data,
    output hrs_dop_sb_t                                 rotate_cell_sb
);

  // ==========================================================================
  // Pipeline layout
  // ==========================================================================

  localparam int SINCOS_LATENCY = 20;
  localparam int ROTATE_LATENCY = 3;

  // s1 input, s2 slot step, s3 half-way jump, s4 phase sum, s5 turn phase
  localparam int PHASE_STAGE = 5;
  localparam int TRIG_STAGE = PHASE_STAGE + SINCOS_LATENCY;
  localparam int SELECT_STAGE = TRIG_STAGE + 1;
  localparam int PRODUCT_STAGE = SELECT_STAGE + ROTATE_LATENCY;
  localparam int OUT_STAGE = PRODUCT_STAGE + 1;

  if (LATENCY != OUT_STAGE) begin : g_latency_check
    $error("hrs_tdm_rotate: LATENCY must be %0d", OUT_STAGE);
  end

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int RECIP_W = 25;
  localparam int STEP_W = RECIP_W + TX_W;
  // The phase sum is kept modulo 2^33, above the top turn bit 23 + LOG2ND
  localparam int SUM_W = W_PHASE + 4 + LOG2_NDMAX;
  localparam int ROUND_BASE = 4;
  localparam int BIN_W_ND = LOG2_NDMAX;
  localparam int W_ROT = W_DOUT + 1;

  localparam logic signed [W_TRIG-1:0] TRIG_ONE = W_TRIG'(2 ** 16);
  localparam logic signed [W_ROT-1:0] CELL_MAX = W_ROT'(2 ** (W_DOUT - 1) - 1);
  localparam logic signed [W_ROT-1:0] CELL_MIN = -CELL_MAX;

  // rnd_away(2^24 / T) of the interface datasheet, section 3.5
  localparam logic [RECIP_W-1:0] RECIP[MAX_SLOTS+1] = '{
      25'd0,
      25'd16777216,
      25'd8388608,
      25'd5592405,
      25'd4194304,
      25'd3355443,
      25'd2796203,
      25'd2396745,
      25'd2097152,
      25'd1864135,
      25'd1677722,
      25'd1525201,
      25'd1398101
  };

  typedef struct packed {
    logic        tdm;
    hrs_dop_sb_t sb;
  } bin_tag_t;

  // ==========================================================================
  // Control and tag pipeline
  // ==========================================================================

  logic                    in_tdm;
  logic [SLOT_COUNT_W-1:0] in_slots;
  logic [   ND_LOG2_W-1:0] in_log2nd;

  assign in_tdm    = job_run[fft_rotate_sb.copy].mode == MODE_TDM;
  assign in_slots  = job_run[fft_rotate_sb.copy].slots;
  assign in_log2nd = job_run[fft_rotate_sb.copy].log2nd;

  logic     valid_s[1:OUT_STAGE];
  bin_tag_t tag_s  [1:OUT_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= OUT_STAGE; k++) begin
        valid_s[k] <= 1'b0;
      end
    end else if (cell_dop_en) begin
      valid_s[1] <= fft_rotate_valid;
      for (int k = 2; k <= OUT_STAGE; k++) begin
        valid_s[k] <= valid_s[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      tag_s[1].tdm <= in_tdm;
      tag_s[1].sb  <= fft_rotate_sb;
      for (int k = 2; k <= OUT_STAGE; k++) begin
        tag_s[k] <= tag_s[k-1];
      end
    end
  end

  // ==========================================================================
  // Slot step and half-way jump
  // ==========================================================================

  logic [  RECIP_W-1:0] recip_s1;
  logic [ND_LOG2_W-1:0] log2nd_s1;
  logic [   STEP_W-1:0] step_s2;
  logic [ND_LOG2_W-1:0] log2nd_s2;
  logic [    SUM_W-1:0] step_s3;
  logic [    SUM_W-1:0] jump_s3;
  logic [ND_LOG2_W-1:0] log2nd_s3;
  logic [ BIN_W_ND-1:0] half_last_s3;

  // Only TDM jobs take a step, so T outside 1 to 12 reads no entry
  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      recip_s1  <= in_tdm && in_slots <= SLOT_COUNT_W'(MAX_SLOTS) ? RECIP[in_slots] : '0;
      log2nd_s1 <= in_log2nd;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      step_s2   <= STEP_W'(tag_s[1].sb.slot) * STEP_W'(recip_s1);
      log2nd_s2 <= log2nd_s1;
    end
  end

  // Bin N_D / 2 starts the negative half at -(N_D / 2) x step
  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      step_s3      <= SUM_W'(step_s2);
      jump_s3      <= -(SUM_W'(step_s2) << (log2nd_s2 - ND_LOG2_W'(1)));
      log2nd_s3    <= log2nd_s2;
      half_last_s3 <= (BIN_W_ND'(1) << (log2nd_s2 - ND_LOG2_W'(1))) - BIN_W_ND'(1);
    end
  end

  // ==========================================================================
  // Phase sum over the bins of a block
  // ==========================================================================

  logic [   SUM_W-1:0] sum_q;
  logic [BIN_W_ND-1:0] bin_q;
  logic [   SUM_W-1:0] sum_next;
  logic [BIN_W_ND-1:0] bin_next;
  logic [   SUM_W-1:0] sum_s4;
  logic [ND_LOG2_W-1:0] log2nd_s4;

  always_comb begin
    if (tag_s[3].sb.first) begin
      bin_next = '0;
      sum_next = '0;
    end else if (bin_q == half_last_s3) begin
      bin_next = bin_q + BIN_W_ND'(1);
      sum_next = jump_s3;
    end else begin
      bin_next = bin_q + BIN_W_ND'(1);
      sum_next = sum_q + step_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
      bin_q <= '0;
    end else if (cell_dop_en && valid_s[3]) begin
      sum_q <= sum_next;
      bin_q <= bin_next;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      sum_s4    <= sum_next;
      log2nd_s4 <= log2nd_s3;
    end
  end

  // ==========================================================================
  // Turn phase and sincos
  // ==========================================================================

  logic [  SUM_W-1:0] sum_rounded;
  logic [W_PHASE-1:0] phase_s5;

  assign sum_rounded = sum_s4 + (SUM_W'(1) << (ND_LOG2_W'(ROUND_BASE - 1) + log2nd_s4));

  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      phase_s5 <= W_PHASE'(sum_rounded >> (ND_LOG2_W'(ROUND_BASE) + log2nd_s4));
    end
  end

  hrs_trig_t sincos_trig;
  hrs_trig_t rotate_trig_s26;

  hrs_sincos #(
      .LATENCY(SINCOS_LATENCY)
  ) u_sincos (
      .clk            (clk),
      .rst_n          (rst_n),
      .en             (cell_dop_en),
      .sincos_in_phase(phase_s5),
      .sincos_out_trig(sincos_trig)
  );

  // Plain and DDMA bins take (1, 0), which the rotation passes exactly. The
  // choice is registered to keep the mode's fan-out off the multipliers.
  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      if (tag_s[TRIG_STAGE].tdm) begin
        rotate_trig_s26 <= sincos_trig;
      end else begin
        rotate_trig_s26.c <= TRIG_ONE;
        rotate_trig_s26.s <= '0;
      end
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  function automatic logic [W_DOUT-1:0] cell_word(input logic signed [W_ROT-1:0] value,
                                                  input logic tdm);
    if (!tdm) begin
      return value[W_DOUT-1:0];
    end else if (value > CELL_MAX) begin
      return CELL_MAX[W_DOUT-1:0];
    end else if (value < CELL_MIN) begin
      return CELL_MIN[W_DOUT-1:0];
    end
    return value[W_DOUT-1:0];
  endfunction

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    logic [2*W_DOUT-1:0] data_s     [1:SELECT_STAGE];
    logic [ 2*W_ROT-1:0] rotate_in;
    logic [ 2*W_ROT-1:0] rotate_out;

    always_ff @(posedge clk) begin
      if (cell_dop_en) begin
        data_s[1] <= fft_rotate_data[lane];
        for (int k = 2; k <= SELECT_STAGE; k++) begin
          data_s[k] <= data_s[k-1];
        end
      end
    end

    // One guard bit, because a full-scale word turned by 45 degrees needs
    // 33 bits before the saturation
    assign rotate_in = {
      data_s[SELECT_STAGE][2*W_DOUT-1],
      data_s[SELECT_STAGE][2*W_DOUT-1:W_DOUT],
      data_s[SELECT_STAGE][W_DOUT-1],
      data_s[SELECT_STAGE][W_DOUT-1:0]
    };

    hrs_rotate #(
        .W       (W_ROT),
        .POSITIVE(1'b0),
        .LATENCY (ROTATE_LATENCY)
    ) u_rotate (
        .clk         (clk),
        .rst_n       (rst_n),
        .en          (cell_dop_en),
        .rot_in_data (rotate_in),
        .rot_in_trig (rotate_trig_s26),
        .rot_out_data(rotate_out)
    );

    always_ff @(posedge clk) begin
      if (cell_dop_en) begin
        rotate_cell_data[lane] <= {
          cell_word(rotate_out[2*W_ROT-1:W_ROT], tag_s[PRODUCT_STAGE].tdm),
          cell_word(rotate_out[W_ROT-1:0], tag_s[PRODUCT_STAGE].tdm)
        };
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign rotate_cell_valid = valid_s[OUT_STAGE];
  assign rotate_cell_sb    = tag_s[OUT_STAGE].sb;

endmodule
