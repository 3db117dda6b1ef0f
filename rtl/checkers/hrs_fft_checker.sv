// ----------------------------------------------------------------------------
// hrs_fft_checker.sv : FFT engine growth, framing, size and exponent assertions
// ----------------------------------------------------------------------------

module hrs_fft_checker #(
    parameter int N_LANES   = 2,
    parameter int LOG2_NMAX = 11,
    parameter int LOG2_NMIN = hrs_pkg::MIN_LOG2N,
    parameter int W_IN      = 22,
    parameter int W_OUT     = 22,
    parameter bit INVERSE   = 1'b0,
    parameter bit FIXED     = 1'b0,
    parameter int N_STAGES  = LOG2_NMAX,
    parameter int W_ZERO    = W_IN,
    parameter int W_FULL    = W_IN + LOG2_NMAX,
    parameter int SIZE_W    = 2,
    parameter int SB_W      = $bits(hrs_pkg::hrs_block_sb_t)
) (
    input logic clk,
    input logic rst_n,
    input logic be_en,
    input logic fft_in_valid,
    input logic fft_in_first,
    input logic fft_in_last,
    input logic [hrs_pkg::LOG2N_W-1:0] fft_in_log2n,
    input logic signed [hrs_pkg::W_EXP-1:0] fft_in_exponent,
    input logic [SB_W-1:0] fft_in_body,
    input logic fft_out_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Data bounds are checked for block floating point only
    input logic [N_LANES-1:0][2*W_OUT-1:0] fft_out_data,
    // verilator lint_on UNUSEDSIGNAL
    input logic fft_out_first,
    input logic fft_out_last,
    input logic [hrs_pkg::LOG2N_W-1:0] fft_out_log2n,
    input logic signed [hrs_pkg::W_EXP-1:0] fft_out_exponent,
    input logic [SB_W-1:0] fft_out_body,
    input logic bf_out_valid[N_STAGES],
    input logic bf_out_first[N_STAGES],
    input logic [SIZE_W-1:0] bf_out_size[N_STAGES],
    input logic [N_LANES-1:0][1:0][W_FULL-1:0] bf_out_data[N_STAGES],
    input logic chain_out_valid[N_STAGES],
    input logic chain_out_first[N_STAGES],
    input logic [SIZE_W-1:0] chain_out_size[N_STAGES],
    input logic [N_LANES-1:0][1:0][W_FULL-1:0] chain_out_data[N_STAGES],
    input logic twiddle_overflow[N_STAGES],
    input logic spectrum_in_valid,
    input logic spectrum_in_first,
    input logic spectrum_in_last,
    input logic [SIZE_W-1:0] spectrum_in_size,
    // verilator lint_off UNUSEDSIGNAL
    // Data bounds are checked for block floating point only
    input logic [N_LANES-1:0][2*W_IN-1:0] fft_in_data,
    // verilator lint_on UNUSEDSIGNAL
    input logic sb_push,
    input logic sb_full,
    input logic [hrs_pkg::LOG2N_W-1:0] sb_head_log2n,
    input logic signed [hrs_pkg::W_EXP-1:0] sb_head_exponent,
    input logic spectrum_valid,
    input logic signed [hrs_pkg::W_EXP-1:0] spectrum_shift,
    input logic signed [hrs_pkg::W_EXP-1:0] out_exponent,
    input logic reorder_bank_clash,
    input logic reorder_read_overlap
);

  import hrs_pkg::*;

  localparam int MANT_LIMIT = 1 << W_MANT;

  // ==========================================================================
  // Exponent range (FFT engine datasheet, section 7)
  // ==========================================================================

  // Chirp exponent -L with L = 20 - bitlen(pk), pk below 2^(W_COND-1)
  localparam int E_CHIRP_MIN = -W_MANT;
  localparam int E_CHIRP_MAX = W_COND - 1 - W_MANT;
  // Normalizer shift r = bitlen(pk) - 20 over a W_FULL-bit peak
  localparam int R_MIN = 1 - W_MANT;
  localparam int R_MAX = W_FULL - W_MANT;
  localparam int R_C = W_IN + LOG2_NMAX - W_OUT;
  // Engine A output, which is engine B input
  localparam int A_OUT_MIN = E_CHIRP_MIN + R_MIN;
  localparam int A_OUT_MAX = E_CHIRP_MAX + R_MAX;

  // The Doppler engine (smallest size below the range engines') takes
  // E_f - n_b, which only its 8-bit field bounds, so there the input range
  // is the one whose output cannot wrap.
  localparam bit DOPPLER = LOG2_NMIN < MIN_LOG2N;
  localparam int EXP_IN_MIN = DOPPLER ? -(1 << (W_EXP - 1)) :
                              (!FIXED && INVERSE) ? A_OUT_MIN : E_CHIRP_MIN;
  localparam int EXP_IN_MAX = DOPPLER ? (1 << (W_EXP - 1)) - 1 - R_C :
                              (!FIXED && INVERSE) ? A_OUT_MAX : E_CHIRP_MAX;
  localparam int EXP_OUT_MIN = FIXED ? EXP_IN_MIN + R_C :
                               INVERSE ? EXP_IN_MIN + R_MIN - LOG2_NMAX : EXP_IN_MIN + R_MIN;
  localparam int EXP_OUT_MAX = FIXED ? EXP_IN_MAX + R_C :
                               INVERSE ? EXP_IN_MAX + R_MAX - LOG2_NMIN : EXP_IN_MAX + R_MAX;
  localparam int SHIFT_MIN = FIXED ? R_C : R_MIN;
  localparam int SHIFT_MAX = FIXED ? R_C : R_MAX;

  // ==========================================================================
  // Growth, every component fits its stage width
  // ==========================================================================

  // A block of size 2^n runs its first butterfly at the stage of span
  // 2^(n-1), stage LOG2_NMAX - n. The stages before pass it through as it
  // came in, and every stage from there adds one bit.
  function automatic bit fits(input logic [W_FULL-1:0] value, input int width);
    logic signed [W_FULL-1:0] top;
    top = signed'(value) >>> (width - 1);
    return top == '0 || top == '1;
  endfunction

  function automatic int applied(input int stage, input logic [SIZE_W-1:0] size);
    int first_stage;
    first_stage = LOG2_NMAX - (LOG2_NMIN + int'(size));
    return stage < first_stage ? 0 : stage - first_stage + 1;
  endfunction

  for (genvar s = 0; s < N_STAGES; s++) begin : g_stage
    for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
      for (genvar c = 0; c < 2; c++) begin : g_comp
        butterfly_growth_a :
        assert property (@(posedge clk) disable iff (!rst_n) bf_out_valid[s] |-> fits(
            bf_out_data[s][lane][c], W_ZERO + applied(s, bf_out_size[s])
        ))
        else
          $error(
              "%m: stage %0d lane %0d component %0d overflows (%0d stages applied)",
              s,
              lane,
              c,
              applied(
                  s, bf_out_size[s]
              )
          );

        twiddle_growth_a :
        assert property (@(posedge clk) disable iff (!rst_n) chain_out_valid[s] |-> fits(
            chain_out_data[s][lane][c], W_ZERO + applied(s, chain_out_size[s])
        ))
        else $error("%m: stage %0d twiddle lane %0d component %0d overflows", s, lane, c);
      end
    end

    // Tags leaving the delay line of the stage and its twiddle multiplier
    hrs_fft_tag_checker #(
        .LOG2_NMAX(LOG2_NMAX),
        .LOG2_NMIN(LOG2_NMIN),
        .SIZE_W   (SIZE_W),
        .POINT    ("butterfly output")
    ) u_bf_tags (
        .clk      (clk),
        .rst_n    (rst_n),
        .be_en    (be_en),
        .tag_valid(bf_out_valid[s]),
        .tag_first(bf_out_first[s]),
        .tag_size (bf_out_size[s])
    );

    hrs_fft_tag_checker #(
        .LOG2_NMAX(LOG2_NMAX),
        .LOG2_NMIN(LOG2_NMIN),
        .SIZE_W   (SIZE_W),
        .POINT    ("twiddle output")
    ) u_chain_tags (
        .clk      (clk),
        .rst_n    (rst_n),
        .be_en    (be_en),
        .tag_valid(chain_out_valid[s]),
        .tag_first(chain_out_first[s]),
        .tag_size (chain_out_size[s])
    );
  end

  // The product is cut to the stage width, so its own flag tells an overflow
  for (genvar s = 0; s < N_STAGES; s++) begin : g_twiddle
    twiddle_width_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_out_valid[s] |-> !twiddle_overflow[s])
    else $error("%m: twiddle product after stage %0d exceeds the stage width", s);
  end

  // Engines A and B rely on an input magnitude of at most sqrt(2) * 2^20
  if (!FIXED) begin : g_input_bound
    for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
      longint in_i;
      longint in_q;
      assign in_i = longint'(signed'(fft_in_data[lane][W_IN-1:0]));
      assign in_q = longint'(signed'(fft_in_data[lane][2*W_IN-1:W_IN]));

      input_magnitude_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          be_en && fft_in_valid |-> in_i * in_i + in_q * in_q <= 64'sd2 << (2 * W_MANT))
      else $error("%m: lane %0d input (%0d, %0d) beyond sqrt(2) * 2^20", lane, in_i, in_q);
    end
  end

  // ==========================================================================
  // Size and the gap before a smaller block
  // ==========================================================================

  size_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && fft_in_valid && fft_in_first |->
      fft_in_log2n >= LOG2N_W'(LOG2_NMIN) && fft_in_log2n <= LOG2N_W'(LOG2_NMAX))
  else $error("%m: block size 2^%0d outside 2^%0d..2^%0d", fft_in_log2n, LOG2_NMIN, LOG2_NMAX);

  // A block of N2 after a block of N1 > N2 must leave N1 - N2 idle advances
  // after the last sample of the N1 block, the difference of the two reorder
  // latencies.
  logic               seen_block_q;
  logic [LOG2N_W-1:0] previous_log2n_q;
  logic [LOG2_NMAX:0] idle_count_q;
  int                 gap_needed;

  assign gap_needed = (1 << previous_log2n_q) - (1 << fft_in_log2n);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_block_q     <= 1'b0;
      previous_log2n_q <= '0;
      idle_count_q     <= '0;
    end else if (be_en) begin
      if (fft_in_valid) begin
        idle_count_q <= '0;
        if (fft_in_first) begin
          seen_block_q     <= 1'b1;
          previous_log2n_q <= fft_in_log2n;
        end
      end else if (!(&idle_count_q)) begin
        idle_count_q <= idle_count_q + 1'b1;
      end
    end
  end

  size_gap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && fft_in_valid && fft_in_first && seen_block_q &&
      fft_in_log2n < previous_log2n_q |-> int'(idle_count_q) >= gap_needed)
  else
    $error(
        "%m: block of 2^%0d after a block of 2^%0d with %0d idle advances, %0d needed",
        fft_in_log2n,
        previous_log2n_q,
        idle_count_q,
        gap_needed
    );

  // ==========================================================================
  // Framing on both sides
  // ==========================================================================

  logic               in_open_q;
  logic               out_open_q;
  logic [   SB_W-1:0] in_block_sb_q;
  logic [   SB_W-1:0] out_block_sb_q;
  logic [LOG2_NMAX:0] in_count_q;
  logic [LOG2_NMAX:0] out_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q   <= 1'b0;
      out_open_q  <= 1'b0;
      in_count_q  <= '0;
      out_count_q <= '0;
    end else if (be_en) begin
      if (fft_in_valid) begin
        in_open_q  <= !fft_in_last;
        in_count_q <= fft_in_first ? (LOG2_NMAX + 1)'(1) : in_count_q + 1'b1;
      end
      if (fft_out_valid) begin
        out_open_q  <= !fft_out_last;
        out_count_q <= fft_out_first ? (LOG2_NMAX + 1)'(1) : out_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_en && fft_in_valid && fft_in_first) begin
      in_block_sb_q <= fft_in_body;
    end
    if (be_en && fft_out_valid && fft_out_first) begin
      out_block_sb_q <= fft_out_body;
    end
  end

  in_contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n) be_en && in_open_q |-> fft_in_valid)
  else $error("%m: input bubble inside a block");

  in_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && fft_in_valid |-> fft_in_first == !in_open_q)
  else $error("%m: input first flag out of place");

  in_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && fft_in_valid |->
      fft_in_last == ((fft_in_first ? 1 : int'(in_count_q) + 1) == (1 << fft_in_log2n)))
  else $error("%m: input last flag not on sample N-1");

  in_sideband_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && fft_in_valid && in_open_q |-> fft_in_body == in_block_sb_q)
  else $error("%m: input sideband changed inside a block");

  out_contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n) be_en && out_open_q |-> fft_out_valid)
  else $error("%m: output bubble inside a block");

  out_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_out_valid |-> fft_out_first == !out_open_q)
  else $error("%m: output first flag out of place");

  out_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_out_valid |->
      fft_out_last == ((fft_out_first ? 1 : int'(out_count_q) + 1) == (1 << fft_out_log2n)))
  else $error("%m: output last flag not on bin N-1");

  out_flags_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fft_out_valid |-> !fft_out_first && !fft_out_last)
  else $error("%m: output first or last without valid");

  out_sideband_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_out_valid && out_open_q |-> fft_out_body == out_block_sb_q)
  else $error("%m: output sideband changed inside a block");

  // Tags at the reorder input, where the block end is derived
  hrs_fft_tag_checker #(
      .LOG2_NMAX(LOG2_NMAX),
      .LOG2_NMIN(LOG2_NMIN),
      .SIZE_W   (SIZE_W),
      .POINT    ("spectrum")
  ) u_spectrum_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .be_en    (be_en),
      .tag_valid(spectrum_in_valid),
      .tag_first(spectrum_in_first),
      .tag_size (spectrum_in_size)
  );

  logic [LOG2_NMAX:0] spectrum_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spectrum_count_q <= '0;
    end else if (be_en && spectrum_in_valid) begin
      spectrum_count_q <= spectrum_in_first ? (LOG2_NMAX + 1)'(1) : spectrum_count_q + 1'b1;
    end
  end

  spectrum_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && spectrum_in_valid |-> spectrum_in_last ==
      ((spectrum_in_first ? 1 : int'(spectrum_count_q) + 1) ==
       (1 << (LOG2_NMIN + int'(spectrum_in_size)))))
  else $error("%m: block end not on the last sample of the spectrum");

  // ==========================================================================
  // Exponent
  // ==========================================================================

  exponent_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && fft_in_valid && fft_in_first |->
      int'(fft_in_exponent) >= EXP_IN_MIN && int'(fft_in_exponent) <= EXP_IN_MAX)
  else $error("%m: input exponent %0d outside %0d..%0d", fft_in_exponent, EXP_IN_MIN, EXP_IN_MAX);

  exponent_shift_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && spectrum_valid |->
      int'(spectrum_shift) >= SHIFT_MIN && int'(spectrum_shift) <= SHIFT_MAX)
  else $error("%m: block shift %0d outside %0d..%0d", spectrum_shift, SHIFT_MIN, SHIFT_MAX);

  exponent_no_wrap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && spectrum_valid |->
      int'(sb_head_exponent) + int'(spectrum_shift) - (INVERSE ? int'(sb_head_log2n) : 0) ==
      int'(out_exponent))
  else
    $error(
        "%m: exponent sum %0d + %0d wraps to %0d", sb_head_exponent, spectrum_shift, out_exponent
    );

  exponent_out_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_out_valid |->
      int'(fft_out_exponent) >= EXP_OUT_MIN && int'(fft_out_exponent) <= EXP_OUT_MAX)
  else
    $error("%m: output exponent %0d outside %0d..%0d", fft_out_exponent, EXP_OUT_MIN, EXP_OUT_MAX);

  // ==========================================================================
  // Normalized output
  // ==========================================================================

  if (!FIXED) begin : g_bfp
    for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
      for (genvar c = 0; c < 2; c++) begin : g_comp
        normalized_a :
        assert property (@(posedge clk) disable iff (!rst_n)
            fft_out_valid |->
            int'(signed'(fft_out_data[lane][c*W_OUT+:W_OUT])) <= MANT_LIMIT &&
            int'(signed'(fft_out_data[lane][c*W_OUT+:W_OUT])) >= -MANT_LIMIT)
        else $error("%m: lane %0d component %0d beyond 2^20 after normalization", lane, c);
      end
    end
  end

  // ==========================================================================
  // Internal resources
  // ==========================================================================

  sideband_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) sb_push |-> !sb_full)
  else $error("%m: sideband queue full at a block start");

  reorder_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n) be_en |-> !reorder_bank_clash)
  else $error("%m: reorder bank written and read in one advance");

  reorder_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) be_en |-> !reorder_read_overlap)
  else $error("%m: reorder read of a block started before the one before had finished");

endmodule

bind hrs_fft hrs_fft_checker #(
    .N_LANES  (N_LANES),
    .LOG2_NMAX(LOG2_NMAX),
    .LOG2_NMIN(LOG2_NMIN),
    .W_IN     (W_IN),
    .W_OUT    (W_OUT),
    .INVERSE  (INVERSE),
    .FIXED    (FIXED),
    .N_STAGES (N_STAGES),
    .W_ZERO   (W_ZERO),
    .W_FULL   (W_FULL),
    .SIZE_W   (SIZE_W),
    .SB_W     (SB_W)
) fft_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .be_en               (be_en),
    .fft_in_valid        (fft_in_valid),
    .fft_in_first        (fft_in_sb.first),
    .fft_in_last         (fft_in_sb.last),
    .fft_in_log2n        (fft_in_sb.log2n),
    .fft_in_exponent     (fft_in_sb.exponent),
    .fft_in_body         (in_sb_body),
    .fft_out_valid       (fft_out_valid),
    .fft_out_data        (fft_out_data),
    .fft_out_first       (fft_out_sb.first),
    .fft_out_last        (fft_out_sb.last),
    .fft_out_log2n       (fft_out_sb.log2n),
    .fft_out_exponent    (fft_out_sb.exponent),
    .fft_out_body        (out_sb_body),
    .bf_out_valid        (bf_out_valid),
    .bf_out_first        (bf_out_first),
    .bf_out_size         (bf_out_size),
    .bf_out_data         (bf_out_data),
    .chain_out_valid     (chain_out_valid),
    .chain_out_first     (chain_out_first),
    .chain_out_size      (chain_out_size),
    .chain_out_data      (chain_out_data),
    .twiddle_overflow    (twiddle_overflow),
    .spectrum_in_valid   (spectrum_in_valid),
    .spectrum_in_first   (spectrum_in_first),
    .spectrum_in_last    (spectrum_in_last),
    .spectrum_in_size    (spectrum_in_size),
    .fft_in_data         (fft_in_data),
    .sb_push             (sb_push),
    .sb_full             (sb_full),
    .sb_head_log2n       (sb_head.log2n),
    .sb_head_exponent    (sb_head.exponent),
    .spectrum_valid      (spectrum_valid),
    .spectrum_shift      (spectrum_shift),
    .out_exponent        (out_exponent),
    .reorder_bank_clash  (reorder_bank_clash),
    .reorder_read_overlap(reorder_read_overlap)
);
