// ----------------------------------------------------------------------------
// hrs_fft_twiddle_mult.sv : pipelined twiddle product after a stage pair
// ----------------------------------------------------------------------------

module hrs_fft_twiddle_mult #(
    parameter int N_LANES = 2,
    parameter int LOG2_NMAX = 11,
    parameter int SPAN_LOG2 = 2,
    parameter int WIDTH = 24,
    parameter int SIZE_W = 2,
    parameter bit INVERSE = 1'b0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               be_en,
    input  logic                               twiddle_in_valid,
    input  logic                               twiddle_in_first,
    input  logic [ SIZE_W-1:0]                 twiddle_in_size,
    input  logic [N_LANES-1:0][1:0][WIDTH-1:0] twiddle_in_data,
    output logic                               twiddle_out_valid,
    output logic                               twiddle_out_first,
    output logic [ SIZE_W-1:0]                 twiddle_out_size,
    output logic [N_LANES-1:0][1:0][WIDTH-1:0] twiddle_out_data,
    output logic                               twiddle_out_overflow
);

  localparam int LATENCY = 6;
  localparam int POS_W = LOG2_NMAX + 1;
  localparam int W_TRIG = 18;
  localparam int FRACTION = 16;
  localparam int W_PROD = WIDTH + W_TRIG;
  localparam int W_ACC = W_PROD + 1;
  localparam int TRIG_SPLIT = 9;
  localparam int W_HI = WIDTH + W_TRIG - TRIG_SPLIT;
  localparam int W_LO = WIDTH + TRIG_SPLIT + 1;
  localparam logic signed [W_ACC-1:0] ROUND_HALF = W_ACC'(1) <<< (FRACTION - 1);
  localparam int EXP_W = SPAN_LOG2 + 2;
  // Table step per unit of exponent, N_MAX / (4 * SPAN); negative only for
  // the leading radix-2 stage, whose exponent is always even.
  localparam int INDEX_SHIFT = LOG2_NMAX - SPAN_LOG2 - 2;
  localparam int SHIFT_UP = INDEX_SHIFT > 0 ? INDEX_SHIFT : 0;
  localparam int SHIFT_DOWN = INDEX_SHIFT < 0 ? -INDEX_SHIFT : 0;
  localparam int TAG_W = SIZE_W + 2;
  // Blocks no longer than the span passed the stage before as a delay and
  // take exponent zero, which returns the sample unchanged
  localparam int ACTIVE_SIZE = SPAN_LOG2 + 1 - hrs_pkg::MIN_LOG2N;
  localparam int IDX_I = 0;
  localparam int IDX_Q = 1;

  logic        [            POS_W-1:0]                 pos_count_q;
  logic        [            POS_W-1:0]                 pos_now;
  logic        [        SPAN_LOG2-1:0]                 offset;
  logic                                                active;
  logic        [            EXP_W-1:0]                 exponent;
  logic        [          LOG2_NMAX:0]                 exponent_wide;
  logic        [        LOG2_NMAX-1:0]                 index_s1;
  logic signed [           W_TRIG-1:0]                 cos_s3;
  logic signed [           W_TRIG-1:0]                 sin_s3;
  logic signed [W_TRIG-TRIG_SPLIT-1:0]                 cos_hi;
  logic signed [W_TRIG-TRIG_SPLIT-1:0]                 sin_hi;
  logic signed [         TRIG_SPLIT:0]                 cos_lo;
  logic signed [         TRIG_SPLIT:0]                 sin_lo;
  logic        [            TAG_W-1:0]                 tag_out;

  logic        [          N_LANES-1:0][1:0][WIDTH-1:0] data_s1;
  logic        [          N_LANES-1:0][1:0][WIDTH-1:0] data_s2;
  logic        [          N_LANES-1:0][1:0][WIDTH-1:0] data_s3;
  logic        [          N_LANES-1:0][1:0]            lane_overflow;

  // ==========================================================================
  // Position and table index
  // ==========================================================================

  assign pos_now = twiddle_in_first ? '0 : pos_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_count_q <= '0;
    end else if (be_en) begin
      pos_count_q <= pos_now + POS_W'(1);
    end
  end

  if (ACTIVE_SIZE <= 0) begin : g_all_sizes
    assign active = twiddle_in_valid;
  end else begin : g_large_sizes
    assign active = twiddle_in_valid && int'(twiddle_in_size) >= ACTIVE_SIZE;
  end

  // Exponent t * (h + 2g) with t, g, h taken from the position
  assign offset = pos_now[SPAN_LOG2-1:0];
  assign exponent = !active ? '0 :
                    (pos_now[SPAN_LOG2] ? {1'b0, offset, 1'b0} : '0) +
                    (pos_now[SPAN_LOG2+1] ? {2'b00, offset} : '0);

  assign exponent_wide = (LOG2_NMAX + 1)'(exponent);

  always_ff @(posedge clk) begin
    if (be_en) begin
      index_s1 <= LOG2_NMAX'((exponent_wide << SHIFT_UP) >> SHIFT_DOWN);
    end
  end

  // ==========================================================================
  // Table, two advances
  // ==========================================================================

  hrs_fft_twiddle_rom #(
      .LOG2_NMAX(LOG2_NMAX)
  ) u_rom (
      .clk      (clk),
      .be_en    (be_en),
      .rom_index(index_s1),
      .rom_cos  (cos_s3),
      .rom_sin  (sin_s3)
  );

  always_ff @(posedge clk) begin
    if (be_en) begin
      data_s1 <= twiddle_in_data;
      data_s2 <= data_s1;
      data_s3 <= data_s2;
    end
  end

  // ==========================================================================
  // Complex product, rot_neg forward and rot_pos inverse
  // ==========================================================================

  // The table value splits into a signed upper half and an unsigned lower
  // half, so stage 4 holds eight narrow products and stage 5 adds them with
  // the rounding constant in one carry chain. A full product in one stage
  // misses the clock at the widest stage.
  assign cos_hi = cos_s3[W_TRIG-1:TRIG_SPLIT];
  assign sin_hi = sin_s3[W_TRIG-1:TRIG_SPLIT];
  assign cos_lo = signed'({1'b0, cos_s3[TRIG_SPLIT-1:0]});
  assign sin_lo = signed'({1'b0, sin_s3[TRIG_SPLIT-1:0]});

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    logic signed [WIDTH-1:0] x_i;
    logic signed [WIDTH-1:0] x_q;
    logic signed [ W_HI-1:0] i_cos_hi_s4;
    logic signed [ W_HI-1:0] q_sin_hi_s4;
    logic signed [ W_HI-1:0] q_cos_hi_s4;
    logic signed [ W_HI-1:0] i_sin_hi_s4;
    logic signed [ W_LO-1:0] i_cos_lo_s4;
    logic signed [ W_LO-1:0] q_sin_lo_s4;
    logic signed [ W_LO-1:0] q_cos_lo_s4;
    logic signed [ W_LO-1:0] i_sin_lo_s4;
    logic signed [W_ACC-1:0] i_cos;
    logic signed [W_ACC-1:0] q_sin;
    logic signed [W_ACC-1:0] q_cos;
    logic signed [W_ACC-1:0] i_sin;
    logic signed [W_ACC-1:0] round_i_s5;
    logic signed [W_ACC-1:0] round_q_s5;
    logic signed [W_ACC-1:0] round_i;
    logic signed [W_ACC-1:0] round_q;

    assign x_i = data_s3[lane][IDX_I];
    assign x_q = data_s3[lane][IDX_Q];

    // Partial products
    always_ff @(posedge clk) begin
      if (be_en) begin
        i_cos_hi_s4 <= x_i * cos_hi;
        q_sin_hi_s4 <= x_q * sin_hi;
        q_cos_hi_s4 <= x_q * cos_hi;
        i_sin_hi_s4 <= x_i * sin_hi;
        i_cos_lo_s4 <= x_i * cos_lo;
        q_sin_lo_s4 <= x_q * sin_lo;
        q_cos_lo_s4 <= x_q * cos_lo;
        i_sin_lo_s4 <= x_i * sin_lo;
      end
    end

    assign i_cos = (W_ACC'(i_cos_hi_s4) <<< TRIG_SPLIT) + W_ACC'(i_cos_lo_s4);
    assign q_sin = (W_ACC'(q_sin_hi_s4) <<< TRIG_SPLIT) + W_ACC'(q_sin_lo_s4);
    assign q_cos = (W_ACC'(q_cos_hi_s4) <<< TRIG_SPLIT) + W_ACC'(q_cos_lo_s4);
    assign i_sin = (W_ACC'(i_sin_hi_s4) <<< TRIG_SPLIT) + W_ACC'(i_sin_lo_s4);

    // Sums with the rounding constant, round half up
    always_ff @(posedge clk) begin
      if (be_en) begin
        if (INVERSE) begin
          round_i_s5 <= i_cos - q_sin + ROUND_HALF;
          round_q_s5 <= q_cos + i_sin + ROUND_HALF;
        end else begin
          round_i_s5 <= i_cos + q_sin + ROUND_HALF;
          round_q_s5 <= q_cos - i_sin + ROUND_HALF;
        end
      end
    end

    // Drop the fraction
    assign round_i = round_i_s5 >>> FRACTION;
    assign round_q = round_q_s5 >>> FRACTION;

    always_ff @(posedge clk) begin
      if (be_en) begin
        twiddle_out_data[lane][IDX_I] <= round_i[WIDTH-1:0];
        twiddle_out_data[lane][IDX_Q] <= round_q[WIDTH-1:0];
      end
    end

    // Sign copies above the stage width, for the bound checker
    assign lane_overflow[lane][IDX_I] = round_i[W_ACC-1:WIDTH-1] != '0 &&
                                        round_i[W_ACC-1:WIDTH-1] != '1;
    assign lane_overflow[lane][IDX_Q] = round_q[W_ACC-1:WIDTH-1] != '0 &&
                                        round_q[W_ACC-1:WIDTH-1] != '1;
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      twiddle_out_overflow <= |lane_overflow;
    end
  end

  // ==========================================================================
  // Tags
  // ==========================================================================

  hrs_fft_tag_delay #(
      .DELAY(LATENCY),
      .WIDTH(TAG_W)
  ) u_tag (
      .clk    (clk),
      .rst_n  (rst_n),
      .be_en  (be_en),
      .tag_in ({twiddle_in_size, twiddle_in_first, twiddle_in_valid}),
      .tag_out(tag_out)
  );

  assign {twiddle_out_size, twiddle_out_first, twiddle_out_valid} = tag_out;

endmodule
