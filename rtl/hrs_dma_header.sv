// ----------------------------------------------------------------------------
// hrs_dma_header.sv : chirp header beats from a slot
// ----------------------------------------------------------------------------

module hrs_dma_header
  import hrs_pkg::*;
#(
    parameter int LOG2_NMAX = 11
) (
    input  hrs_slot_t                         header_slot,
    input  logic      [MAX_CHANNELS-1:0][7:0] header_bursts,
    input  logic      [      W_PEAK-1:0]      header_peak_bits,
    input  logic                              header_beat,
    output logic      [  AXI_DATA_W-1:0]      header_data
);

  localparam int WORDS_PER_BEAT = AXI_DATA_W / 32;
  localparam int RESIDUAL_WORD = 12 - WORDS_PER_BEAT;
  localparam int PEAK_WORD = 13 - WORDS_PER_BEAT;
  localparam logic signed [W_EXP-1:0] R_C = W_EXP'(W_WIN + LOG2_NMAX - W_OUT);

  hrs_chirp_rec_t                            rec;
  logic           [         W_EXP-1:0]       exp_out;
  logic           [      SAMPLE_W+1:0]       bins_to_end;
  logic           [      SAMPLE_W-1:0]       bins_kept;
  logic           [WORDS_PER_BEAT-1:0][31:0] words;

  assign rec = header_slot.rec;
  assign exp_out = header_slot.exp_chirp + R_C;

  // Kept bins stop at N - 1
  always_comb begin
    bins_to_end = (SAMPLE_W + 2)'(1) << rec.log2n;
    bins_to_end = bins_to_end - (SAMPLE_W + 2)'(rec.bin_first);
    if (bins_to_end[SAMPLE_W+1]) begin
      bins_kept = '0;
    end else if ((SAMPLE_W + 2)'(rec.bin_count) > bins_to_end) begin
      bins_kept = bins_to_end[SAMPLE_W-1:0];
    end else begin
      bins_kept = rec.bin_count;
    end
  end

  // Words 8 to 11 hold the interference burst counts, four channels a word,
  // word 12 the residual energy and word 13 the peak bits
  always_comb begin
    words = '0;
    if (!header_beat) begin
      words[0]        = rec.frame;
      words[1][15:0]  = rec.chirp;
      words[1][17:16] = rec.profile;
      words[1][19:18] = header_slot.fit.decision;
      words[1][23:20] = rec.log2n;
      words[1][31:24] = exp_out;
      words[2][11:0]  = rec.samples;
      words[2][27:16] = bins_kept;
      words[3][10:0]  = rec.bin_first;
      words[3][18:16] = rec.order;
      words[3][19]    = rec.basis_bank;
      words[3][20]    = rec.window_bank;
      words[4][3:0]   = header_slot.flags.short_flag;
      words[4][7:4]   = header_slot.flags.long_flag;
      words[4][8]     = header_slot.flags.misaligned;
      words[4][9]     = header_slot.flags.late;
      words[4][10]    = header_slot.flags.timeout;
      words[4][11]    = header_slot.flags.ref_clip;
      words[4][31:16] = header_slot.flags.clip;
      words[5][15:0]  = header_slot.fit.rms;
      words[6][15:0]  = header_slot.fit.hold_count;
      words[6][31:16] = header_slot.fit.jumps;
      words[7][8:0]   = header_slot.fit.reject_cause;
      words[7][31:16] = header_slot.fit.fit_id;
    end else begin
      for (int w = 0; w < MAX_CHANNELS / 4; w++) begin
        words[w] = header_bursts[4*w+:4];
      end
      words[RESIDUAL_WORD] = header_slot.fit.residual;
      words[PEAK_WORD][W_PEAK-1:0] = header_peak_bits;
    end
  end

  assign header_data = words;

  // The coefficients and the mitigation settings are not in the header
  logic unused_ok;
  assign unused_ok = ^{header_slot.coef, rec.ref_step, rec.curvature, rec.mit};

endmodule
