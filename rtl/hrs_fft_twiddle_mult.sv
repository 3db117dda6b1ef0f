// ----------------------------------------------------------------------------
// hrs_fft_twiddle_mult.sv : pipelined twiddle product after a stage pair
// ----------------------------------------------------------------------------

module hrs_fft_twiddle_mult #(
    parameter int N_LANES = 2,
    parameter int LOG2_NMAX = 11,
    parameter int LOG2_NMIN = hrs_pkg::MIN_LOG2N,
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

  localparam int LATENCY = 7;
  localparam int POS_W = LOG2_NMAX + 1;
  localparam int W_TRIG = 18;
  localparam int FRACTION = 16;
  localparam int W_ACC = WIDTH + W_TRIG + 1;
  localparam logic signed [W_ACC-1:0] ROUND_HALF = W_ACC'(1) <<< (FRACTION - 1);
  // Sample and table value are each split into a signed upper and an
  // unsigned lower part. Partial products of one weight are summed over the
  // two terms of the output first, and the weights are joined over two more
  // advances, so that no advance holds a carry chain much longer than half
  // the product.
  localparam int X_LO_W = WIDTH / 2;
  localparam int X_HI_W = WIDTH - X_LO_W;
  localparam int T_LO_W = W_TRIG / 2;
  localparam int T_HI_W = W_TRIG - T_LO_W;
  localparam int W_HH = X_HI_W + T_HI_W + 1;
  localparam int W_HL = X_HI_W + T_LO_W + 2;
  localparam int W_LH = X_LO_W + T_HI_W + 2;
  localparam int W_LL = X_LO_W + T_LO_W + 3;
  localparam int W_HIGH = X_HI_W + W_TRIG + 2;
  localparam int W_LOW = X_LO_W + W_TRIG + 3;
  localparam int EXP_W = SPAN_LOG2 + 2;
  // Table step per unit of exponent, N_MAX / (4 * SPAN); negative only for
  // the leading radix-2 stage, whose exponent is always even.
  localparam int INDEX_SHIFT = LOG2_NMAX - SPAN_LOG2 - 2;
  localparam int SHIFT_UP = INDEX_SHIFT > 0 ? INDEX_SHIFT : 0;
  localparam int SHIFT_DOWN = INDEX_SHIFT < 0 ? -INDEX_SHIFT : 0;
  localparam int TAG_W = SIZE_W + 2;
  // Blocks no longer than the span passed the stage before as a delay and
  // take exponent zero, which returns the sample unchanged
  localparam int ACTIVE_SIZE = SPAN_LOG2 + 1 - LOG2_NMIN;
  localparam int IDX_I = 0;
  localparam int IDX_Q = 1;
  localparam int IDX_COS = 0;
  localparam int IDX_SIN = 1;
  localparam int IDX_HI = 0;
  localparam int IDX_LO = 1;
  // One table copy for each half of every sample component, so that no table
  // bit drives more than one partial product
  localparam int COPIES = 4 * N_LANES;

  logic [    POS_W-1:0]                        pos_count_q;
  logic [    POS_W-1:0]                        pos_now;
  logic [SPAN_LOG2-1:0]                        offset;
  logic                                        active;
  logic [    EXP_W-1:0]                        exponent;
  logic [  LOG2_NMAX:0]                        exponent_wide;
  logic [LOG2_NMAX-1:0]                        index_s1;
  logic [   COPIES-1:0][W_TRIG-1:0]            cos_s3;
  logic [   COPIES-1:0][W_TRIG-1:0]            sin_s3;
  logic [    TAG_W-1:0]                        tag_out;

  logic [  N_LANES-1:0][       1:0][WIDTH-1:0] data_s1;
  logic [  N_LANES-1:0][       1:0][WIDTH-1:0] data_s2;
  // Sample copies for the cosine and the sine products, kept apart because
  // synthesis joins registers that are equal from reset on
  (* keep *)logic [  N_LANES-1:0][       1:0][WIDTH-1:0] data_s3       [2];
  logic [  N_LANES-1:0][       1:0]            lane_overflow;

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
      .LOG2_NMAX(LOG2_NMAX),
      .COPIES   (COPIES)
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
      for (int trig = 0; trig < 2; trig++) begin
        data_s3[trig] <= data_s2;
      end
    end
  end

  // ==========================================================================
  // Partial products, rot_neg forward and rot_pos inverse
  // ==========================================================================

  // Term signs of yi = xi c + xq s and yq = xq c - xi s (forward), or
  // yi = xi c - xq s and yq = xq c + xi s (inverse)
  localparam bit SUBTRACT_I = INVERSE;
  localparam bit SUBTRACT_Q = !INVERSE;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    logic signed [  W_HH-2:0] hi_hi_s4[2] [2];
    logic signed [  W_HL-2:0] hi_lo_s4[2] [2];
    logic signed [  W_LH-2:0] lo_hi_s4[2] [2];
    logic signed [  W_LL-2:0] lo_lo_s4[2] [2];
    logic signed [  W_HH-1:0] hi_hi_s5[2];
    logic signed [  W_HL-1:0] hi_lo_s5[2];
    logic signed [  W_LH-1:0] lo_hi_s5[2];
    logic signed [  W_LL-1:0] lo_lo_s5[2];
    logic signed [W_HIGH-1:0] high_s6 [2];
    logic signed [ W_LOW-1:0] low_s6  [2];

    // Sixteen narrow products, indexed by sample component and table
    for (genvar comp = 0; comp < 2; comp++) begin : g_comp
      for (genvar trig = 0; trig < 2; trig++) begin : g_trig
        logic        [ WIDTH-1:0] x;
        logic        [W_TRIG-1:0] t_for_hi;
        logic        [W_TRIG-1:0] t_for_lo;
        logic signed [X_HI_W-1:0] x_hi;
        logic signed [  X_LO_W:0] x_lo;
        logic signed [T_HI_W-1:0] t_hi_x_hi;
        logic signed [T_HI_W-1:0] t_hi_x_lo;
        logic signed [  T_LO_W:0] t_lo_x_hi;
        logic signed [  T_LO_W:0] t_lo_x_lo;

        // Table halves from the copy of the sample half they meet
        assign x = data_s3[trig][lane][comp];
        assign t_for_hi = trig == IDX_SIN ? sin_s3[4*lane+2*comp+IDX_HI] :
                                            cos_s3[4*lane+2*comp+IDX_HI];
        assign t_for_lo = trig == IDX_SIN ? sin_s3[4*lane+2*comp+IDX_LO] :
                                            cos_s3[4*lane+2*comp+IDX_LO];

        assign x_hi = signed'(x[WIDTH-1:X_LO_W]);
        assign x_lo = signed'({1'b0, x[X_LO_W-1:0]});
        assign t_hi_x_hi = signed'(t_for_hi[W_TRIG-1:T_LO_W]);
        assign t_hi_x_lo = signed'(t_for_lo[W_TRIG-1:T_LO_W]);
        assign t_lo_x_hi = signed'({1'b0, t_for_hi[T_LO_W-1:0]});
        assign t_lo_x_lo = signed'({1'b0, t_for_lo[T_LO_W-1:0]});

        always_ff @(posedge clk) begin
          if (be_en) begin
            hi_hi_s4[comp][trig] <= x_hi * t_hi_x_hi;
            hi_lo_s4[comp][trig] <= x_hi * t_lo_x_hi;
            lo_hi_s4[comp][trig] <= x_lo * t_hi_x_lo;
            lo_lo_s4[comp][trig] <= x_lo * t_lo_x_lo;
          end
        end
      end
    end

    // Both terms of each output, one weight at a time, with the rounding
    // half in the lowest weight
    always_ff @(posedge clk) begin
      if (be_en) begin
        hi_hi_s5[IDX_I] <= SUBTRACT_I ?
            W_HH'(hi_hi_s4[IDX_I][IDX_COS]) - W_HH'(hi_hi_s4[IDX_Q][IDX_SIN]) :
            W_HH'(hi_hi_s4[IDX_I][IDX_COS]) + W_HH'(hi_hi_s4[IDX_Q][IDX_SIN]);
        hi_lo_s5[IDX_I] <= SUBTRACT_I ?
            W_HL'(hi_lo_s4[IDX_I][IDX_COS]) - W_HL'(hi_lo_s4[IDX_Q][IDX_SIN]) :
            W_HL'(hi_lo_s4[IDX_I][IDX_COS]) + W_HL'(hi_lo_s4[IDX_Q][IDX_SIN]);
        lo_hi_s5[IDX_I] <= SUBTRACT_I ?
            W_LH'(lo_hi_s4[IDX_I][IDX_COS]) - W_LH'(lo_hi_s4[IDX_Q][IDX_SIN]) :
            W_LH'(lo_hi_s4[IDX_I][IDX_COS]) + W_LH'(lo_hi_s4[IDX_Q][IDX_SIN]);
        lo_lo_s5[IDX_I] <= (SUBTRACT_I ?
            W_LL'(lo_lo_s4[IDX_I][IDX_COS]) - W_LL'(lo_lo_s4[IDX_Q][IDX_SIN]) :
            W_LL'(lo_lo_s4[IDX_I][IDX_COS]) + W_LL'(lo_lo_s4[IDX_Q][IDX_SIN])) +
            W_LL'(ROUND_HALF);
        hi_hi_s5[IDX_Q] <= SUBTRACT_Q ?
            W_HH'(hi_hi_s4[IDX_Q][IDX_COS]) - W_HH'(hi_hi_s4[IDX_I][IDX_SIN]) :
            W_HH'(hi_hi_s4[IDX_Q][IDX_COS]) + W_HH'(hi_hi_s4[IDX_I][IDX_SIN]);
        hi_lo_s5[IDX_Q] <= SUBTRACT_Q ?
            W_HL'(hi_lo_s4[IDX_Q][IDX_COS]) - W_HL'(hi_lo_s4[IDX_I][IDX_SIN]) :
            W_HL'(hi_lo_s4[IDX_Q][IDX_COS]) + W_HL'(hi_lo_s4[IDX_I][IDX_SIN]);
        lo_hi_s5[IDX_Q] <= SUBTRACT_Q ?
            W_LH'(lo_hi_s4[IDX_Q][IDX_COS]) - W_LH'(lo_hi_s4[IDX_I][IDX_SIN]) :
            W_LH'(lo_hi_s4[IDX_Q][IDX_COS]) + W_LH'(lo_hi_s4[IDX_I][IDX_SIN]);
        lo_lo_s5[IDX_Q] <= (SUBTRACT_Q ?
            W_LL'(lo_lo_s4[IDX_Q][IDX_COS]) - W_LL'(lo_lo_s4[IDX_I][IDX_SIN]) :
            W_LL'(lo_lo_s4[IDX_Q][IDX_COS]) + W_LL'(lo_lo_s4[IDX_I][IDX_SIN])) +
            W_LL'(ROUND_HALF);
      end
    end

    // Upper and lower halves of the sample weight
    for (genvar comp = 0; comp < 2; comp++) begin : g_half
      always_ff @(posedge clk) begin
        if (be_en) begin
          high_s6[comp] <= (W_HIGH'(hi_hi_s5[comp]) <<< T_LO_W) + W_HIGH'(hi_lo_s5[comp]);
          low_s6[comp]  <= (W_LOW'(lo_hi_s5[comp]) <<< T_LO_W) + W_LOW'(lo_lo_s5[comp]);
        end
      end
    end

    // Whole sum, then drop the fraction
    for (genvar comp = 0; comp < 2; comp++) begin : g_out
      logic signed [W_ACC-1:0] total;
      logic signed [W_ACC-1:0] rounded;

      assign total   = (W_ACC'(high_s6[comp]) <<< X_LO_W) + W_ACC'(low_s6[comp]);
      assign rounded = total >>> FRACTION;

      always_ff @(posedge clk) begin
        if (be_en) begin
          twiddle_out_data[lane][comp] <= rounded[WIDTH-1:0];
        end
      end

      // Sign copies above the stage width, for the bound checker
      assign lane_overflow[lane][comp] = rounded[W_ACC-1:WIDTH-1] != '0 &&
                                         rounded[W_ACC-1:WIDTH-1] != '1;
    end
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
