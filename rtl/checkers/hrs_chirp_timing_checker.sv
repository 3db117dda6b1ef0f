// ----------------------------------------------------------------------------
// hrs_chirp_timing_checker.sv : chirp and bank ownership assertions
// ----------------------------------------------------------------------------

module hrs_chirp_timing_checker
  import hrs_pkg::*;
#(
    parameter int N_STREAMS = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input hrs_beat_tag_t [   N_STREAMS-1:0] timing_cond_tag,
    input logic          [   N_STREAMS-1:0] ingest_timing_valid,
    input logic                             cbuf_timing_free,
    input logic          [CBUF_ENTRY_W-1:0] cbuf_timing_free_entry,
    input logic                             timing_cbuf_open,
    input logic          [CBUF_ENTRY_W-1:0] timing_cbuf_open_entry,
    input logic                             timing_cbuf_close,
    input logic          [CBUF_ENTRY_W-1:0] timing_cbuf_close_entry,
    input logic                             timing_regs_err_valid,
    input hrs_err_rec_t                     timing_regs_err,
    input logic                             regs_timing_err_ready,
    input logic                             chirp_next,
    input logic                             open_now,
    input logic                             open_dropped,
    input logic          [CBUF_ENTRY_W-1:0] open_bank,
    input logic                             frame_end_send,
    input logic                             end_release,
    input logic                             end_hold,
    input logic                             end_load,
    input logic                             frame_active,
    input logic                             cbuf_timing_overrun,
    input logic                             chirp_open,
    input logic                             chirp_dropped,
    input logic                             chirp_overrun,
    input logic                             overrun_now,
    input logic                             close_now,
    input logic                             overrun_wait,
    input logic                             timing_est_open,
    input logic                             timing_est_open_dropped,
    input logic                             timing_est_close,
    input logic                             seq_frame_pulse,
    input logic                             seq_chirp_pulse,
    input logic          [   PROFILE_W-1:0] open_profile,
    input logic          [    SAMPLE_W-1:0] open_samples,
    input logic          [     LOG2N_W-1:0] open_log2n,
    input logic                             open_window_bank,
    input logic                             open_basis_bank,
    input logic          [             1:0] timing_regs_window_claim,
    input logic          [             1:0] timing_regs_basis_claim,
    input logic                             timing_frame_start,
    input logic                             timing_desc_take,
    input logic                             regs_timing_desc_empty,
    input logic                             dma_timing_frames_full,
    input logic                             frame_has_desc
);

  logic [CBUF_ENTRIES-1:0] owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      if (timing_cbuf_close) begin
        owned_q[timing_cbuf_close_entry] <= 1'b0;
      end
      if (timing_cbuf_open) begin
        owned_q[timing_cbuf_open_entry] <= 1'b1;
      end
    end
  end

  // Bank ownership
  open_free_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_now && !open_dropped |-> cbuf_timing_free && open_bank == cbuf_timing_free_entry)
  else $error("%m: chirp opened without a free entry");

  open_unowned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open |-> !owned_q[timing_cbuf_open_entry]
                           || (timing_cbuf_close && timing_cbuf_close_entry == timing_cbuf_open_entry))
  else $error("%m: entry %0d opened twice", timing_cbuf_open_entry);

  close_owned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_close |-> owned_q[timing_cbuf_close_entry])
  else $error("%m: entry %0d closed without an open", timing_cbuf_close_entry);

  one_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      owned_q
  ) <= 1 || (timing_cbuf_close && $countones(
      owned_q
  ) == 2))
  else $error("%m: two chirps open");

  // Table banks of a chirp are claimed in the two cycles before the chirp
  // buffer and the estimator hold them
  logic [1:0] window_claim_q;
  logic [1:0] basis_claim_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_claim_q <= '0;
      basis_claim_q  <= '0;
    end else begin
      window_claim_q <= timing_regs_window_claim;
      basis_claim_q  <= timing_regs_basis_claim;
    end
  end

  claim_window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open |-> timing_regs_window_claim[open_window_bank]
                           && window_claim_q[open_window_bank])
  else $error("%m: window bank %0d of an open not claimed", open_window_bank);

  claim_basis_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_est_open |-> timing_regs_basis_claim[open_basis_bank]
                          && basis_claim_q[open_basis_bank])
  else $error("%m: basis bank %0d of an open not claimed", open_basis_bank);

  // Tags
  for (genvar stream = 0; stream < N_STREAMS; stream++) begin : g_stream
    store_in_chirp_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_cond_tag[stream].store |-> ingest_timing_valid[stream] && chirp_next)
    else $error("%m: stream %0d stored outside a chirp", stream);

    store_one_bank_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_cond_tag[stream].store && timing_cond_tag[0].store
        |-> timing_cond_tag[stream].bank == timing_cond_tag[0].bank)
    else $error("%m: streams write two banks in one cycle");
  end

  // Descriptor take. The queue pop, the DMA's frame table and the frame's
  // own state follow this one decision.
  desc_take_rule_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_desc_take == (timing_frame_start && !regs_timing_desc_empty && !dma_timing_frames_full))
  else $error("%m: descriptor taken against the queue or the frame table");

  desc_take_frame_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_frame_start |=> frame_has_desc == $past(timing_desc_take))
  else $error("%m: frame descriptor state differs from the take");

  frame_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      timing_frame_start && !regs_timing_desc_empty && dma_timing_frames_full);

  // Frame ends, one a cycle
  frame_end_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_end_send && end_release))
  else $error("%m: two frame ends in one cycle");

  // The held frame end is one register. It belongs to a frame that is no
  // longer active, and a new end is held only when the old one leaves.
  end_hold_inactive_a :
  assert property (@(posedge clk) disable iff (!rst_n) end_hold |-> !frame_active)
  else $error("%m: frame end held while its frame is active");

  end_hold_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) end_hold && end_load |-> end_release)
  else $error("%m: held frame end overwritten");

  // The chirp buffer reports an overrun only for the stored chirp that is
  // open here, at most once. A later pulse would miss the chirp's records
  // and its frame's dropped count.
  overrun_open_chirp_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_timing_overrun |-> chirp_open && !chirp_dropped && !chirp_overrun)
  else $error("%m: overrun reported without a stored chirp open");

  overrun_count_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(overrun_now && overrun_wait))
  else $error("%m: two overruns waiting to be counted");

  // Estimator events
  est_open_with_cbuf_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open |-> timing_est_open && !timing_est_open_dropped)
  else $error("%m: chirp-buffer open without its estimator open");

  est_close_with_cbuf_a :
  assert property (@(posedge clk) disable iff (!rst_n) timing_cbuf_close |-> timing_est_close)
  else $error("%m: chirp-buffer close without its estimator close");

  // Error log port
  err_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_regs_err_valid && !regs_timing_err_ready |=> timing_regs_err_valid
                                                          && $stable(
      timing_regs_err
  ))
  else $error("%m: error record withdrawn before it was taken");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  logic [SAMPLE_W:0] open_length;

  assign open_length = (SAMPLE_W + 1)'(1) << open_log2n;

  // Pulses
  pulses_together_c :
  cover property (@(posedge clk) disable iff (!rst_n) seq_frame_pulse && seq_chirp_pulse);

  // Overrun drops, also in the close cycle
  overrun_c :
  cover property (@(posedge clk) disable iff (!rst_n) overrun_now);

  overrun_at_close_c :
  cover property (@(posedge clk) disable iff (!rst_n) overrun_now && close_now);

  est_open_dropped_c :
  cover property (@(posedge clk) disable iff (!rst_n) timing_est_open && timing_est_open_dropped);

  // Profiles of opened chirps
  profile_0_c :
  cover property (@(posedge clk) disable iff (!rst_n) timing_cbuf_open && open_profile == 2'd0);

  profile_1_c :
  cover property (@(posedge clk) disable iff (!rst_n) timing_cbuf_open && open_profile == 2'd1);

  profile_2_c :
  cover property (@(posedge clk) disable iff (!rst_n) timing_cbuf_open && open_profile == 2'd2);

  profile_3_c :
  cover property (@(posedge clk) disable iff (!rst_n) timing_cbuf_open && open_profile == 2'd3);

  // Sizes
  size_256_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open && open_log2n == LOG2N_W'(8));

  size_512_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open && open_log2n == LOG2N_W'(9));

  size_1024_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open && open_log2n == LOG2N_W'(10));

  size_2048_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open && open_log2n == LOG2N_W'(11));

  // Samples per chirp against N
  samples_one_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open && open_samples == SAMPLE_W'(1));

  samples_full_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open && (SAMPLE_W + 1)'(open_samples) == open_length);

  samples_short_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open && (SAMPLE_W + 1)'(open_samples) < open_length);

endmodule

bind hrs_chirp_timing hrs_chirp_timing_checker #(
    .N_STREAMS(N_STREAMS)
) u_timing_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .timing_cond_tag         (timing_cond_tag),
    .ingest_timing_valid     (ingest_timing_valid),
    .cbuf_timing_free        (cbuf_timing_free),
    .cbuf_timing_free_entry  (cbuf_timing_free_entry),
    .timing_cbuf_open        (timing_cbuf_open),
    .timing_cbuf_open_entry  (timing_cbuf_open_entry),
    .timing_cbuf_close       (timing_cbuf_close),
    .timing_cbuf_close_entry (timing_cbuf_close_entry),
    .timing_regs_err_valid   (timing_regs_err_valid),
    .timing_regs_err         (timing_regs_err),
    .regs_timing_err_ready   (regs_timing_err_ready),
    .chirp_next              (chirp_next),
    .open_now                (open_now),
    .open_dropped            (open_dropped),
    .open_bank               (open_bank),
    .frame_end_send          (frame_end_send),
    .end_release             (end_release),
    .end_hold                (end_hold_q),
    .end_load                (count_end_now || frame_end_held),
    .frame_active            (frame_active_q),
    .cbuf_timing_overrun     (cbuf_timing_overrun),
    .chirp_open              (chirp_open_q),
    .chirp_dropped           (chirp_dropped_q),
    .chirp_overrun           (chirp_overrun_q),
    .overrun_now             (overrun_now),
    .close_now               (close_now),
    .overrun_wait            (overrun_wait_q),
    .timing_est_open         (timing_est_open),
    .timing_est_open_dropped (timing_est_open_dropped),
    .timing_est_close        (timing_est_close),
    .seq_frame_pulse         (seq_frame_pulse),
    .seq_chirp_pulse         (seq_chirp_pulse),
    .open_profile            (timing_cbuf_open_rec.profile),
    .open_samples            (timing_cbuf_open_rec.samples),
    .open_log2n              (timing_cbuf_open_rec.log2n),
    .open_window_bank        (timing_cbuf_open_rec.window_bank),
    .open_basis_bank         (timing_cbuf_open_rec.basis_bank),
    .timing_regs_window_claim(timing_regs_window_claim),
    .timing_regs_basis_claim (timing_regs_basis_claim),
    .timing_frame_start      (timing_frame_start),
    .timing_desc_take        (timing_desc_take),
    .regs_timing_desc_empty  (regs_timing_desc_empty),
    .dma_timing_frames_full  (dma_timing_frames_full),
    .frame_has_desc          (frame_has_desc_q)
);
