// ----------------------------------------------------------------------------
// hrs_fft.sv : streaming radix-2^2 delay-feedback FFT engine
// ----------------------------------------------------------------------------

module hrs_fft #(
    parameter int  N_LANES   = 2,
    parameter int  LOG2_NMAX = 11,
    parameter int  LOG2_NMIN = hrs_pkg::MIN_LOG2N,
    parameter int  W_IN      = 22,
    parameter int  W_OUT     = 22,
    parameter bit  INVERSE   = 1'b0,
    parameter bit  FIXED     = 1'b0,
    parameter type SB_T      = hrs_pkg::hrs_block_sb_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            be_en,
    input  logic                            fft_in_valid,
    input  logic [N_LANES-1:0][ 2*W_IN-1:0] fft_in_data,
    input  SB_T                             fft_in_sb,
    output logic                            fft_out_valid,
    output logic [N_LANES-1:0][2*W_OUT-1:0] fft_out_data,
    output SB_T                             fft_out_sb,
    output logic                            fft_empty
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int N_STAGES = LOG2_NMAX;
  localparam int W_ZERO = FIXED ? W_IN + 1 : W_IN;
  localparam int W_FULL = W_ZERO + N_STAGES;
  localparam int R_C = W_IN + LOG2_NMAX - W_OUT;
  localparam int W_MANT_BFP = hrs_pkg::W_MANT;
  localparam int N_COMP = 2 * N_LANES;
  // Read data meets the block shift after the peak tree has finished
  localparam int NORM_ALIGN = $clog2(N_COMP) + 1;
  // Blocks of the smallest size inside the engine at once: its latency of
  // section 4 plus the block, over the block. The range engines keep their
  // sixteen entries.
  localparam int N_TWIDDLES = LOG2_NMAX / 2;
  localparam int LATENCY_C = FIXED ? 7 : N_LANES > 1 ? 10 : 9;
  localparam int NMIN_INSIDE = ((1 << LOG2_NMIN) * 2 + (1 << LOG2_NMAX) - 2 + LOG2_NMAX +
                                7 * N_TWIDDLES + LATENCY_C) / (1 << LOG2_NMIN) + 1;
  localparam int SB_DEPTH = NMIN_INSIDE > 16 ? 1 << $clog2(NMIN_INSIDE) : 16;
  localparam int SB_W = $bits(SB_T);
  localparam int BLOCKS_W = $clog2(SB_DEPTH + 1);
  // Block size code n - LOG2_NMIN, carried with every sample
  localparam int N_SIZES = LOG2_NMAX - LOG2_NMIN + 1;
  localparam int SIZE_W = N_SIZES > 1 ? $clog2(N_SIZES) : 1;

  typedef logic [N_LANES-1:0][1:0][W_FULL-1:0] full_data_t;

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic                    in_valid_s0;
  logic                    in_first_s0;
  logic       [SIZE_W-1:0] in_size_s0;
  full_data_t              in_data_s0;
  logic                    in_accept;

  assign in_accept = be_en && fft_in_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s0 <= 1'b0;
      in_first_s0 <= 1'b0;
      in_size_s0  <= '0;
    end else if (be_en) begin
      in_valid_s0 <= fft_in_valid;
      in_first_s0 <= fft_in_valid && fft_in_sb.first;
      in_size_s0  <= SIZE_W'(int'(fft_in_sb.log2n) - LOG2_NMIN);
    end
  end

  // Sign-extend every component to the full width
  always_ff @(posedge clk) begin
    if (be_en) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        in_data_s0[lane][0] <= W_FULL'(signed'(fft_in_data[lane][W_IN-1:0]));
        in_data_s0[lane][1] <= W_FULL'(signed'(fft_in_data[lane][2*W_IN-1:W_IN]));
      end
    end
  end

  // ==========================================================================
  // Stage chain
  // ==========================================================================

  // Every block enters at the first stage. Stages of span N and above pass
  // a block of size N through as a delay, so the chain has the same latency
  // for every size. Chain values are kept sign-extended to the full width,
  // and every stage takes only its own width from them.
  logic                    chain_in_valid  [N_STAGES];
  logic                    chain_in_first  [N_STAGES];
  logic       [SIZE_W-1:0] chain_in_size   [N_STAGES];
  full_data_t              chain_in_data   [N_STAGES];
  logic                    bf_out_valid    [N_STAGES];
  logic                    bf_out_first    [N_STAGES];
  logic       [SIZE_W-1:0] bf_out_size     [N_STAGES];
  full_data_t              bf_out_data     [N_STAGES];
  logic                    chain_out_valid [N_STAGES];
  logic                    chain_out_first [N_STAGES];
  logic       [SIZE_W-1:0] chain_out_size  [N_STAGES];
  full_data_t              chain_out_data  [N_STAGES];
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic                    twiddle_overflow[N_STAGES];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar s = 0; s < N_STAGES; s++) begin : g_stage
    localparam int SPAN_LOG2 = N_STAGES - 1 - s;
    localparam int W_STAGE = W_ZERO + s;
    localparam bit ROTATE_J = (SPAN_LOG2 % 2 == 0) && (SPAN_LOG2 < N_STAGES - 1);
    localparam bit HAS_TWIDDLE = (SPAN_LOG2 % 2 == 0) && (SPAN_LOG2 >= 2);

    logic [N_LANES-1:0][1:0][W_STAGE-1:0] stage_in;
    logic [N_LANES-1:0][1:0][  W_STAGE:0] stage_out;

    if (s == 0) begin : g_first
      assign chain_in_valid[s] = in_valid_s0;
      assign chain_in_first[s] = in_first_s0;
      assign chain_in_size[s]  = in_size_s0;
      assign chain_in_data[s]  = in_data_s0;
    end else begin : g_next
      assign chain_in_valid[s] = chain_out_valid[s-1];
      assign chain_in_first[s] = chain_out_first[s-1];
      assign chain_in_size[s]  = chain_out_size[s-1];
      assign chain_in_data[s]  = chain_out_data[s-1];
    end

    for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
      for (genvar c = 0; c < 2; c++) begin : g_comp
        assign stage_in[lane][c] = chain_in_data[s][lane][c][W_STAGE-1:0];
        assign bf_out_data[s][lane][c] = W_FULL'(signed'(stage_out[lane][c]));
      end
    end

    hrs_fft_bf_stage #(
        .N_LANES  (N_LANES),
        .LOG2_NMAX(LOG2_NMAX),
        .LOG2_NMIN(LOG2_NMIN),
        .SPAN_LOG2(SPAN_LOG2),
        .WIDTH    (W_STAGE),
        .SIZE_W   (SIZE_W),
        .ROTATE_J (ROTATE_J),
        .INVERSE  (INVERSE)
    ) u_bf (
        .clk            (clk),
        .rst_n          (rst_n),
        .be_en          (be_en),
        .stage_in_valid (chain_in_valid[s]),
        .stage_in_first (chain_in_first[s]),
        .stage_in_size  (chain_in_size[s]),
        .stage_in_data  (stage_in),
        .stage_out_valid(bf_out_valid[s]),
        .stage_out_first(bf_out_first[s]),
        .stage_out_size (bf_out_size[s]),
        .stage_out_data (stage_out)
    );

    if (HAS_TWIDDLE) begin : g_twiddle
      logic [N_LANES-1:0][1:0][W_STAGE:0] twiddle_out;

      hrs_fft_twiddle_mult #(
          .N_LANES  (N_LANES),
          .LOG2_NMAX(LOG2_NMAX),
          .LOG2_NMIN(LOG2_NMIN),
          .SPAN_LOG2(SPAN_LOG2),
          .WIDTH    (W_STAGE + 1),
          .SIZE_W   (SIZE_W),
          .INVERSE  (INVERSE)
      ) u_twiddle (
          .clk                 (clk),
          .rst_n               (rst_n),
          .be_en               (be_en),
          .twiddle_in_valid    (bf_out_valid[s]),
          .twiddle_in_first    (bf_out_first[s]),
          .twiddle_in_size     (bf_out_size[s]),
          .twiddle_in_data     (stage_out),
          .twiddle_out_valid   (chain_out_valid[s]),
          .twiddle_out_first   (chain_out_first[s]),
          .twiddle_out_size    (chain_out_size[s]),
          .twiddle_out_data    (twiddle_out),
          .twiddle_out_overflow(twiddle_overflow[s])
      );

      for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
        for (genvar c = 0; c < 2; c++) begin : g_comp
          assign chain_out_data[s][lane][c] = W_FULL'(signed'(twiddle_out[lane][c]));
        end
      end
    end else begin : g_plain
      assign twiddle_overflow[s] = 1'b0;
      assign chain_out_valid[s]  = bf_out_valid[s];
      assign chain_out_first[s]  = bf_out_first[s];
      assign chain_out_size[s]   = bf_out_size[s];
      assign chain_out_data[s]   = bf_out_data[s];
    end
  end

  // ==========================================================================
  // Block end at the chain output
  // ==========================================================================

  logic                 spectrum_in_valid;
  logic                 spectrum_in_first;
  logic                 spectrum_in_last;
  logic [   SIZE_W-1:0] spectrum_in_size;
  logic [LOG2_NMAX-1:0] end_count_q;
  logic [LOG2_NMAX-1:0] end_pos;
  logic [LOG2_NMAX-1:0] end_last_pos;

  assign spectrum_in_valid = chain_out_valid[N_STAGES-1];
  assign spectrum_in_first = chain_out_first[N_STAGES-1];
  assign spectrum_in_size  = chain_out_size[N_STAGES-1];

  assign end_pos           = spectrum_in_first ? '0 : end_count_q;
  assign end_last_pos      = LOG2_NMAX'((1 << (LOG2_NMIN + int'(spectrum_in_size))) - 1);
  assign spectrum_in_last  = spectrum_in_valid && end_pos == end_last_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_count_q <= '0;
    end else if (be_en) begin
      end_count_q <= end_pos + LOG2_NMAX'(1);
    end
  end

  // ==========================================================================
  // Output ordering and scaling
  // ==========================================================================

  logic                                             spectrum_valid;
  logic                                             spectrum_first;
  logic                                             spectrum_last;
  logic        [       N_LANES-1:0][1:0][W_OUT-1:0] spectrum_data;
  logic signed [hrs_pkg::W_EXP-1:0]                 spectrum_shift;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic                                             reorder_bank_clash;
  logic                                             reorder_read_overlap;
  // verilator lint_on UNUSEDSIGNAL

  if (!FIXED) begin : g_bfp
    logic                             peak_done;
    logic                             peak_bank;
    logic signed [hrs_pkg::W_EXP-1:0] peak_shift;
    logic                             write_bank;
    logic                             read_valid;
    logic                             read_first;
    logic                             read_last;
    logic                             read_bank;
    full_data_t                       read_data;

    hrs_fft_reorder #(
        .N_LANES  (N_LANES),
        .LOG2_NMAX(LOG2_NMAX),
        .LOG2_NMIN(LOG2_NMIN),
        .WIDTH    (W_FULL),
        .SIZE_W   (SIZE_W)
    ) u_reorder (
        .clk                 (clk),
        .rst_n               (rst_n),
        .be_en               (be_en),
        .reorder_in_valid    (spectrum_in_valid),
        .reorder_in_first    (spectrum_in_first),
        .reorder_in_last     (spectrum_in_last),
        .reorder_in_size     (spectrum_in_size),
        .reorder_in_data     (chain_out_data[N_STAGES-1]),
        .reorder_in_bank     (write_bank),
        .reorder_out_valid   (read_valid),
        .reorder_out_first   (read_first),
        .reorder_out_last    (read_last),
        .reorder_out_bank    (read_bank),
        .reorder_out_data    (read_data),
        .reorder_bank_clash  (reorder_bank_clash),
        .reorder_read_overlap(reorder_read_overlap)
    );

    hrs_fft_peak #(
        .N_LANES(N_LANES),
        .WIDTH  (W_FULL),
        .W_MANT (W_MANT_BFP),
        .W_SHIFT(hrs_pkg::W_EXP)
    ) u_peak (
        .clk          (clk),
        .rst_n        (rst_n),
        .be_en        (be_en),
        .peak_in_valid(spectrum_in_valid),
        .peak_in_first(spectrum_in_first),
        .peak_in_last (spectrum_in_last),
        .peak_in_bank (write_bank),
        .peak_in_data (chain_out_data[N_STAGES-1]),
        .peak_done    (peak_done),
        .peak_bank    (peak_bank),
        .peak_shift   (peak_shift)
    );

    hrs_fft_normalize #(
        .N_LANES(N_LANES),
        .WIDTH  (W_FULL),
        .W_OUT  (W_OUT),
        .W_MANT (W_MANT_BFP),
        .W_SHIFT(hrs_pkg::W_EXP),
        .ALIGN  (NORM_ALIGN)
    ) u_normalize (
        .clk           (clk),
        .rst_n         (rst_n),
        .be_en         (be_en),
        .peak_done     (peak_done),
        .peak_bank     (peak_bank),
        .peak_shift    (peak_shift),
        .norm_in_valid (read_valid),
        .norm_in_first (read_first),
        .norm_in_last  (read_last),
        .norm_in_bank  (read_bank),
        .norm_in_data  (read_data),
        .norm_out_valid(spectrum_valid),
        .norm_out_first(spectrum_first),
        .norm_out_last (spectrum_last),
        .norm_out_shift(spectrum_shift),
        .norm_out_data (spectrum_data)
    );

  end else begin : g_fixed
    logic                               round_valid;
    logic                               round_first;
    logic                               round_last;
    logic [ SIZE_W-1:0]                 round_size;
    logic [N_LANES-1:0][1:0][W_OUT-1:0] round_data;

    hrs_fft_round #(
        .N_LANES(N_LANES),
        .WIDTH  (W_FULL),
        .W_OUT  (W_OUT),
        .SHIFT  (R_C),
        .SIZE_W (SIZE_W)
    ) u_round (
        .clk            (clk),
        .rst_n          (rst_n),
        .be_en          (be_en),
        .round_in_valid (spectrum_in_valid),
        .round_in_first (spectrum_in_first),
        .round_in_last  (spectrum_in_last),
        .round_in_size  (spectrum_in_size),
        .round_in_data  (chain_out_data[N_STAGES-1]),
        .round_out_valid(round_valid),
        .round_out_first(round_first),
        .round_out_last (round_last),
        .round_out_size (round_size),
        .round_out_data (round_data)
    );

    hrs_fft_reorder #(
        .N_LANES  (N_LANES),
        .LOG2_NMAX(LOG2_NMAX),
        .LOG2_NMIN(LOG2_NMIN),
        .WIDTH    (W_OUT),
        .SIZE_W   (SIZE_W)
    ) u_reorder (
        .clk                 (clk),
        .rst_n               (rst_n),
        .be_en               (be_en),
        .reorder_in_valid    (round_valid),
        .reorder_in_first    (round_first),
        .reorder_in_last     (round_last),
        .reorder_in_size     (round_size),
        .reorder_in_data     (round_data),
        // verilator lint_off PINCONNECTEMPTY
        // Fixed mode has no peak, so the bank tags are not needed
        .reorder_in_bank     (),
        .reorder_out_valid   (spectrum_valid),
        .reorder_out_first   (spectrum_first),
        .reorder_out_last    (spectrum_last),
        .reorder_out_bank    (),
        // verilator lint_on PINCONNECTEMPTY
        .reorder_out_data    (spectrum_data),
        .reorder_bank_clash  (reorder_bank_clash),
        .reorder_read_overlap(reorder_read_overlap)
    );

    assign spectrum_shift = hrs_pkg::W_EXP'(R_C);
  end

  // ==========================================================================
  // Sideband queue and occupancy
  // ==========================================================================

  SB_T                              sb_head;
  logic        [          SB_W-1:0] sb_head_bits;
  logic                             sb_push;
  logic                             sb_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic                             sb_full;
  // verilator lint_on UNUSEDSIGNAL
  logic        [      BLOCKS_W-1:0] sb_count;
  logic signed [hrs_pkg::W_EXP-1:0] out_exponent;

  assign sb_push = in_accept && fft_in_sb.first;
  assign sb_pop  = be_en && spectrum_valid && spectrum_last;

  hrs_fifo #(
      .DEPTH(SB_DEPTH),
      .WIDTH(SB_W)
  ) u_sb_fifo (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (sb_push),
      .fifo_push_data  (fft_in_sb),
      .fifo_full       (sb_full),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy comes from the count alone
      .fifo_almost_full(),
      .fifo_pop        (sb_pop),
      .fifo_pop_data   (sb_head_bits),
      .fifo_empty      (),
      // verilator lint_on PINCONNECTEMPTY
      .fifo_count      (sb_count)
  );

  assign sb_head   = SB_T'(sb_head_bits);

  // A block leaves the count once its last sample sits in the output flops
  assign fft_empty = sb_count == '0;

  // ==========================================================================
  // Sideband bits for the bound checker
  // ==========================================================================

  // A bind cannot pass a type parameter in every tool of the flow, so the
  // checker takes the sideband's named fields and the rest of it as bits.
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  SB_T in_sb_body;
  SB_T out_sb_body;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    in_sb_body        = fft_in_sb;
    in_sb_body.first  = 1'b0;
    in_sb_body.last   = 1'b0;
    out_sb_body       = fft_out_sb;
    out_sb_body.first = 1'b0;
    out_sb_body.last  = 1'b0;
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  // The inverse carries its 1/N in the exponent
  assign out_exponent = sb_head.exponent + spectrum_shift -
                        (INVERSE ? hrs_pkg::W_EXP'(sb_head.log2n) : hrs_pkg::W_EXP'(0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_out_valid <= 1'b0;
      fft_out_sb    <= '0;
    end else if (be_en) begin
      fft_out_valid       <= spectrum_valid;
      fft_out_sb          <= sb_head;
      fft_out_sb.first    <= spectrum_valid && spectrum_first;
      fft_out_sb.last     <= spectrum_valid && spectrum_last;
      fft_out_sb.exponent <= out_exponent;
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        fft_out_data[lane] <= {spectrum_data[lane][1], spectrum_data[lane][0]};
      end
    end
  end

  // Elaboration checks
  if (N_LANES < 1 || N_LANES > hrs_pkg::MAX_LANES || LOG2_NMIN < 2 || LOG2_NMAX < LOG2_NMIN ||
      LOG2_NMAX > hrs_pkg::MAX_LOG2N) begin : g_bad_size
    $error("hrs_fft: N_LANES, LOG2_NMIN or LOG2_NMAX outside the package limits");
  end

endmodule
