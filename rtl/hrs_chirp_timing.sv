// ----------------------------------------------------------------------------
// hrs_chirp_timing.sv : frames, chirps, beat tags and flags
// ----------------------------------------------------------------------------

module hrs_chirp_timing
  import hrs_pkg::*;
#(
    parameter int N_STREAMS  = 4,
    parameter int N_CHANNELS = 16,
    parameter int LOG2_NMAX  = 11
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                seq_frame_pulse,
    input  logic                                                seq_chirp_pulse,
    input  logic             [             1:0]                 seq_profile,
    input  logic                                                regs_timing_enable,
    input  hrs_timing_cfg_t                                     regs_timing_cfg,
    input  hrs_profile_t     [  N_PROFILES-1:0]                 regs_timing_profiles,
    input  hrs_coef_t        [  N_PROFILES-1:0]                 regs_timing_seeds,
    input  logic                                                regs_timing_parity,
    input  logic                                                regs_timing_desc_empty,
    input  logic             [            15:0]                 regs_timing_desc_count,
    input  logic                                                dma_timing_frames_full,
    input  logic             [   N_STREAMS-1:0]                 ingest_timing_valid,
    input  logic             [   N_STREAMS-1:0]                 ingest_timing_last,
    input  logic             [   N_STREAMS-1:0][COND_LANES-1:0] ingest_timing_clip,
    input  logic             [   N_STREAMS-1:0]                 ingest_timing_wait,
    output hrs_beat_tag_t    [   N_STREAMS-1:0]                 timing_cond_tag,
    output logic                                                timing_frame_start,
    output logic                                                timing_desc_take,
    output logic             [            31:0]                 timing_frame_number,
    input  logic                                                cbuf_timing_free,
    input  logic             [CBUF_ENTRY_W-1:0]                 cbuf_timing_free_entry,
    input  logic                                                cbuf_timing_overrun,
    output logic                                                timing_cbuf_open,
    output logic             [CBUF_ENTRY_W-1:0]                 timing_cbuf_open_entry,
    output hrs_chirp_rec_t                                      timing_cbuf_open_rec,
    output hrs_coef_t                                           timing_cbuf_open_coef,
    output logic                                                timing_cbuf_close,
    output logic             [CBUF_ENTRY_W-1:0]                 timing_cbuf_close_entry,
    output hrs_chirp_flags_t                                    timing_cbuf_close_flags,
    output logic                                                timing_est_open,
    output logic                                                timing_est_open_dropped,
    output logic             [CBUF_ENTRY_W-1:0]                 timing_est_open_entry,
    output hrs_chirp_rec_t                                      timing_est_open_rec,
    output hrs_profile_t                                        timing_est_open_profile,
    output hrs_coef_t                                           timing_est_open_seed,
    output logic                                                timing_est_close,
    output hrs_chirp_flags_t                                    timing_est_close_flags,
    output logic                                                timing_dma_frame_end,
    output hrs_frame_end_t                                      timing_dma_frame_end_info,
    output logic                                                timing_regs_err_valid,
    output hrs_err_rec_t                                        timing_regs_err,
    input  logic                                                regs_timing_err_ready,
    output logic             [    STREAM_W+2:0]                 timing_regs_err_lost,
    output hrs_count_evt_t                                      timing_regs_count,
    output logic                                                timing_regs_irq_dropped,
    output logic                                                timing_regs_irq_desc_empty,
    output logic                                                timing_regs_frame_full,
    output logic                                                timing_regs_chirp_open,
    output logic             [             1:0]                 timing_regs_window_claim,
    output logic             [             1:0]                 timing_regs_basis_claim
);

  localparam int BEAT_W = 16;
  localparam int AGE_W = 24;
  localparam int SKEW_W = 16;
  localparam int GUARD_W = 9;
  localparam int COUNT_W = STREAM_W + 1;
  localparam int CLIP_COUNT_W = CHANNEL_W + 2;
  localparam int RX_LANES = REF_LANE;

  if (N_CHANNELS != RX_LANES * N_STREAMS || LOG2_NMAX > MAX_LOG2N) begin : g_bad_build
    $error(
        "hrs_chirp_timing: %0d channels on %0d streams, LOG2_NMAX %0d",
        N_CHANNELS,
        N_STREAMS,
        LOG2_NMAX
    );
  end

  // ==========================================================================
  // Pulses, aligned with the ingest register
  // ==========================================================================

  logic                 frame_pulse_s1;
  logic                 chirp_pulse_s1;
  logic [PROFILE_W-1:0] profile_s1;
  logic                 enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_pulse_s1 <= 1'b0;
      chirp_pulse_s1 <= 1'b0;
      profile_s1     <= '0;
      enable_q       <= 1'b0;
    end else begin
      frame_pulse_s1 <= seq_frame_pulse;
      chirp_pulse_s1 <= seq_chirp_pulse;
      profile_s1     <= seq_profile;
      enable_q       <= regs_timing_enable;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  // Frame
  logic            [            31:0]             frame_number_q;
  logic                                           frame_seen_q;
  logic                                           frame_has_desc_q;
  logic                                           frame_refused_q;
  logic                                           frame_active_q;
  logic                                           frame_stopped_q;
  logic            [            15:0]             frame_count_q;
  logic            [            15:0]             frame_chirp_q;
  logic            [            15:0]             frame_opened_q;
  logic            [            15:0]             frame_dropped_q;

  // Open chirp
  logic                                           chirp_open_q;
  logic                                           open_pending_q;
  logic                                           chirp_dropped_q;
  logic                                           chirp_overrun_q;
  hrs_err_code_e                                  chirp_drop_code_q;
  logic            [CBUF_ENTRY_W-1:0]             chirp_bank_q;
  logic            [            31:0]             chirp_frame_q;
  logic                                           chirp_refused_q;
  logic            [            15:0]             chirp_number_q;
  logic            [            15:0]             chirp_count_q;
  logic            [   PROFILE_W-1:0]             chirp_profile_q;
  logic            [    SAMPLE_W-1:0]             chirp_samples_q;
  hrs_timing_cfg_t                                chirp_cfg_q;
  logic            [       AGE_W-1:0]             age_q;
  logic            [      SKEW_W-1:0]             skew_age_q;
  logic                                           first_any_q;
  logic            [     GUARD_W-1:0]             guard_q;
  logic            [   N_STREAMS-1:0][BEAT_W-1:0] delivered_q;
  logic            [   N_STREAMS-1:0]             seen_q;
  logic            [   N_STREAMS-1:0]             late_q;
  logic            [   N_STREAMS-1:0]             skew_q;
  logic            [   N_STREAMS-1:0]             tlast_q;
  logic            [   N_STREAMS-1:0]             open_beat_q;
  logic            [   N_STREAMS-1:0]             open_last_q;
  logic            [MAX_CHANNELS-1:0]             clip_q;
  logic                                           ref_clip_q;

  // ==========================================================================
  // Events of this cycle
  // ==========================================================================

  logic                                           frame_start;
  logic                                           desc_take;
  logic                                           frame_refused;
  logic                                           chirp_request;
  logic            [    SAMPLE_W-1:0]             samples_now;
  hrs_timing_cfg_t                                cfg_now;
  logic                                           all_done;
  logic                                           guard_close;
  logic                                           timeout_close;
  logic                                           close_now;
  logic                                           open_now;
  logic                                           open_has_desc;
  logic            [            15:0]             open_count;
  logic            [            15:0]             open_number;
  logic                                           open_in_count;
  logic                                           open_counted;
  hrs_err_code_e                                  open_drop_code;
  logic                                           open_dropped;
  logic            [CBUF_ENTRY_W-1:0]             open_bank;
  logic                                           chirp_next;
  logic            [            31:0]             frame_number_next;

  assign frame_start = frame_pulse_s1 & regs_timing_enable;
  assign chirp_request = chirp_pulse_s1 & regs_timing_enable;

  // Descriptor take. A frame that finds eight frames awaiting completion
  // leaves the head descriptor queued and runs without one. This one signal
  // pops the queue and fills the DMA's frame table.
  assign desc_take = frame_start & ~regs_timing_desc_empty & ~dma_timing_frames_full;
  assign frame_refused = frame_start & ~regs_timing_desc_empty & dma_timing_frames_full;

  // A chirp opened last cycle has its active registers settled only now,
  // so its settings come straight from the registers for one cycle.
  assign samples_now = open_pending_q ? regs_timing_profiles[chirp_profile_q].samples
                                      : chirp_samples_q;
  assign cfg_now = open_pending_q ? regs_timing_cfg : chirp_cfg_q;

  always_comb begin
    all_done = 1'b1;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      all_done &= delivered_q[stream] >= BEAT_W'(samples_now);
    end
  end

  assign guard_close   = all_done && guard_q == GUARD_W'(cfg_now.close_guard);
  assign timeout_close = age_q >= cfg_now.close_timeout;
  assign close_now     = chirp_open_q & (guard_close | timeout_close | frame_start | chirp_request);

  // Open and drop decision
  assign open_now      = chirp_request;
  assign open_has_desc = frame_start ? desc_take : frame_has_desc_q;
  assign open_count    = frame_start ? regs_timing_desc_count : frame_count_q;
  assign open_number   = frame_start ? '0 : frame_chirp_q;
  assign open_counted  = open_in_count && (frame_start || frame_active_q);
  assign open_bank     = cbuf_timing_free_entry;

  // Chirp 0 of a new frame is below any COUNT but zero. The compare of the
  // registered numbers stays off the path from the frame pulse.
  always_comb begin
    if (frame_start) begin
      open_in_count = open_has_desc && regs_timing_desc_count != '0;
    end else begin
      open_in_count = open_has_desc && frame_chirp_q < frame_count_q;
    end
  end

  // A frame ended by ENABLE has its descriptor closed, so every later chirp
  // of it is NO_DESC whatever its number. A frame ended by COUNT is inactive
  // too, but its later chirps are all at or above COUNT.
  always_comb begin
    open_drop_code = ERR_NONE;
    if (!open_has_desc || (!frame_start && frame_stopped_q)) begin
      open_drop_code = ERR_NO_DESC;
    end else if (!open_in_count) begin
      open_drop_code = ERR_OVER_COUNT;
    end else if (!cbuf_timing_free) begin
      open_drop_code = ERR_DROPPED;
    end
  end

  assign open_dropped = open_drop_code != ERR_NONE;
  assign chirp_next   = open_now | (chirp_open_q & ~close_now);

  // Overrun of the chirp buffer drops the open chirp, once, and only a chirp
  // that holds an entry. It may come in the cycle the chirp closes.
  logic overrun_now;

  assign overrun_now = cbuf_timing_overrun & chirp_open_q & ~chirp_dropped_q & ~chirp_overrun_q;

  // ==========================================================================
  // Beat tags
  // ==========================================================================

  logic [N_STREAMS-1:0]             beat_index_ok;
  logic [N_STREAMS-1:0][BEAT_W-1:0] beat_index;
  logic [N_STREAMS-1:0]             beat_in_chirp;
  logic [N_STREAMS-1:0]             beat_store;
  logic [N_STREAMS-1:0]             beat_long;
  logic [N_STREAMS-1:0]             beat_stray;
  logic [N_STREAMS-1:0]             beat_last_bad;
  logic                             tag_dropped;
  logic                             tag_bank;
  logic                             tag_parity;

  assign tag_dropped = open_now ? open_dropped : chirp_dropped_q | chirp_overrun_q;
  assign tag_bank    = open_now ? open_bank[0] : chirp_bank_q[0];
  assign tag_parity  = frame_start ? ~regs_timing_parity : regs_timing_parity;

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      beat_index[stream] = open_now ? '0 : delivered_q[stream];
      beat_index_ok[stream] = open_now || beat_index[stream] < BEAT_W'(samples_now);
      beat_in_chirp[stream] = ingest_timing_valid[stream] & chirp_next;
      beat_store[stream] = beat_in_chirp[stream] & beat_index_ok[stream] & ~tag_dropped;
      beat_long[stream] = beat_in_chirp[stream] & ~beat_index_ok[stream];
      beat_stray[stream] = ingest_timing_valid[stream] & ~chirp_next & regs_timing_enable;
      beat_last_bad[stream] = beat_in_chirp[stream] & ~open_now
                            & (ingest_timing_last[stream]
                               != (beat_index[stream] == BEAT_W'(samples_now) - BEAT_W'(1)));

      timing_cond_tag[stream].store = beat_store[stream];
      timing_cond_tag[stream].bank = tag_bank;
      timing_cond_tag[stream].index = beat_index[stream][INDEX_W-1:0];
      timing_cond_tag[stream].parity = tag_parity;
      timing_cond_tag[stream].ref_valid = beat_in_chirp[stream] & beat_index_ok[stream];
    end
  end

  // ==========================================================================
  // Flags of the open chirp
  // ==========================================================================

  logic [   N_STREAMS-1:0] late_now;
  logic [   N_STREAMS-1:0] skew_now;
  logic [   N_STREAMS-1:0] open_last_bad;
  logic [   N_STREAMS-1:0] final_late;
  logic [   N_STREAMS-1:0] final_tlast;
  logic [   N_STREAMS-1:0] final_short;
  logic [   N_STREAMS-1:0] final_long;
  logic [MAX_CHANNELS-1:0] beat_clip;
  logic                    beat_ref_clip;
  logic [CLIP_COUNT_W-1:0] clip_in_range;

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      late_now[stream] = age_q > AGE_W'(cfg_now.late_window) && !seen_q[stream];
      skew_now[stream] = ingest_timing_valid[stream] && !seen_q[stream] && first_any_q
                       && skew_age_q > cfg_now.skew_window;
      // Beat 0 of a chirp is checked against tlast once S is known
      open_last_bad[stream] = open_pending_q && open_beat_q[stream]
                            && open_last_q[stream] != (samples_now == SAMPLE_W'(1));
      final_short[stream] = delivered_q[stream] < BEAT_W'(samples_now);
      final_long[stream] = delivered_q[stream] > BEAT_W'(samples_now);
    end
  end

  assign final_late  = late_q | late_now;
  assign final_tlast = tlast_q | open_last_bad;

  // Clipped samples at beats 0 to S-1, whether the chirp is stored or
  // dropped, so the flags, the record and CNT_CLIP describe the input
  always_comb begin
    beat_clip = '0;
    beat_ref_clip = 1'b0;
    clip_in_range = '0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (beat_in_chirp[stream] && beat_index_ok[stream]) begin
        for (int lane = 0; lane < RX_LANES; lane++) begin
          beat_clip[stream*RX_LANES+lane] = ingest_timing_clip[stream][lane];
          clip_in_range += CLIP_COUNT_W'(ingest_timing_clip[stream][lane]);
        end
        if (stream == 0) begin
          beat_ref_clip = ingest_timing_clip[0][REF_LANE];
        end
      end
    end
  end

  // ==========================================================================
  // Chirp state update
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_open_q      <= 1'b0;
      open_pending_q    <= 1'b0;
      chirp_dropped_q   <= 1'b0;
      chirp_overrun_q   <= 1'b0;
      chirp_drop_code_q <= ERR_NONE;
      chirp_bank_q      <= '0;
      chirp_frame_q     <= '0;
      chirp_refused_q   <= 1'b0;
      chirp_number_q    <= '0;
      chirp_count_q     <= '0;
      chirp_profile_q   <= '0;
    end else begin
      chirp_open_q   <= chirp_next;
      open_pending_q <= open_now;
      if (open_now) begin
        chirp_overrun_q <= 1'b0;
      end else if (overrun_now) begin
        chirp_overrun_q <= 1'b1;
      end
      if (open_now) begin
        chirp_dropped_q   <= open_dropped;
        chirp_drop_code_q <= open_drop_code;
        chirp_bank_q      <= open_bank;
        chirp_frame_q     <= frame_number_next;
        chirp_refused_q   <= frame_start ? frame_refused : frame_refused_q;
        chirp_number_q    <= open_number;
        chirp_count_q     <= open_count;
        chirp_profile_q   <= profile_s1;
      end
    end
  end

  // Settings of the chirp, taken the cycle after the open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_samples_q <= SAMPLE_W'(1);
      chirp_cfg_q     <= '0;
    end else if (open_pending_q) begin
      chirp_samples_q <= samples_now;
      chirp_cfg_q     <= cfg_now;
    end
  end

  // Age, skew and guard counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q       <= '0;
      skew_age_q  <= '0;
      first_any_q <= 1'b0;
      guard_q     <= '0;
    end else if (open_now) begin
      age_q       <= AGE_W'(1);
      first_any_q <= |ingest_timing_valid;
      skew_age_q  <= SKEW_W'(|ingest_timing_valid);
      guard_q     <= '0;
    end else if (chirp_open_q) begin
      if (age_q != '1) begin
        age_q <= age_q + AGE_W'(1);
      end
      if ((first_any_q || |ingest_timing_valid) && skew_age_q != '1) begin
        skew_age_q <= skew_age_q + SKEW_W'(1);
      end
      first_any_q <= first_any_q | (|ingest_timing_valid);
      if (!all_done) begin
        guard_q <= '0;
      end else if (guard_q != '1) begin
        guard_q <= guard_q + GUARD_W'(1);
      end
    end
  end

  // Per-stream flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q <= '0;
      seen_q      <= '0;
      late_q      <= '0;
      skew_q      <= '0;
      tlast_q     <= '0;
      open_beat_q <= '0;
      open_last_q <= '0;
      clip_q      <= '0;
      ref_clip_q  <= 1'b0;
    end else if (open_now) begin
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        delivered_q[stream] <= BEAT_W'(ingest_timing_valid[stream]);
      end
      seen_q      <= ingest_timing_valid;
      late_q      <= '0;
      skew_q      <= '0;
      tlast_q     <= '0;
      open_beat_q <= ingest_timing_valid;
      open_last_q <= ingest_timing_last;
      clip_q      <= beat_clip;
      ref_clip_q  <= beat_ref_clip;
    end else if (chirp_open_q) begin
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        if (ingest_timing_valid[stream] && delivered_q[stream] != '1) begin
          delivered_q[stream] <= delivered_q[stream] + BEAT_W'(1);
        end
      end
      seen_q     <= seen_q | ingest_timing_valid;
      late_q     <= final_late;
      skew_q     <= skew_q | skew_now;
      tlast_q    <= final_tlast | beat_last_bad;
      clip_q     <= clip_q | beat_clip;
      ref_clip_q <= ref_clip_q | beat_ref_clip;
    end
  end

  // ==========================================================================
  // Frames
  // ==========================================================================

  logic                  frame_end_now;
  logic                  frame_end_held;
  logic                  frame_end_send;
  hrs_frame_end_t        frame_end_info;
  logic                  count_end_now;
  hrs_frame_end_t        count_end_info;
  logic                  chirp_live;
  logic                  end_hold_q;
  hrs_frame_end_t        end_hold_info_q;
  logic                  end_release;
  hrs_frame_end_t        end_release_info;
  logic           [15:0] opened_next;
  logic           [15:0] dropped_next;
  logic           [15:0] frame_chirp_next;

  assign frame_number_next = frame_start && frame_seen_q ? frame_number_q + 32'd1 : frame_number_q;

  always_comb begin
    frame_chirp_next = frame_chirp_q;
    if (open_now) begin
      frame_chirp_next = open_number == '1 ? open_number : open_number + 16'd1;
    end else if (frame_start) begin
      frame_chirp_next = '0;
    end
  end

  // The frame in progress ends on the next pulse or on ENABLE falling
  assign frame_end_now = frame_active_q & (frame_start | (enable_q & ~regs_timing_enable));
  assign frame_end_info = '{
          frame: frame_number_q,
          opened: frame_opened_q,
          dropped: frame_dropped_q + 16'(overrun_now)
      };

  // An overrun in the cycle of a frame pulse belongs to the frame that ends
  always_comb begin
    opened_next  = frame_start ? '0 : frame_opened_q;
    dropped_next = frame_start ? '0 : frame_dropped_q + 16'(overrun_now);
    if (open_now && open_counted) begin
      opened_next  = opened_next + 16'd1;
      dropped_next = dropped_next + 16'(open_drop_code == ERR_DROPPED);
    end
  end

  // Reaching COUNT ends the frame too, at the open of its last chirp
  assign count_end_now = open_now && open_counted && opened_next == open_count;
  assign count_end_info = '{
          frame: frame_number_next,
          opened: opened_next,
          dropped: dropped_next
      };

  // A stored chirp can still be dropped by overrun until it closes. A frame
  // that ends while such a chirp is open (COUNT reached at its open, or
  // ENABLE falling) holds its end until the chirp closes or is dropped, so
  // the dropped count is final. The COUNT end is held from the cycle after
  // the open, which sends it two cycles after the open when the chirp was
  // dropped at open, so it never meets the end of the frame before it.
  assign chirp_live = chirp_open_q & ~chirp_dropped_q & ~chirp_overrun_q & ~close_now & ~overrun_now;
  assign frame_end_held = frame_end_now & ~frame_start & chirp_live;
  assign frame_end_send = frame_end_now & ~frame_end_held;
  assign end_release = end_hold_q & ~chirp_live;

  always_comb begin
    end_release_info         = end_hold_info_q;
    end_release_info.dropped = end_hold_info_q.dropped + 16'(overrun_now);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_hold_q      <= 1'b0;
      end_hold_info_q <= '0;
    end else if (count_end_now) begin
      end_hold_q      <= 1'b1;
      end_hold_info_q <= count_end_info;
    end else if (frame_end_held) begin
      end_hold_q      <= 1'b1;
      end_hold_info_q <= frame_end_info;
    end else if (end_release) begin
      end_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_number_q   <= '0;
      frame_seen_q     <= 1'b0;
      frame_has_desc_q <= 1'b0;
      frame_refused_q  <= 1'b0;
      frame_active_q   <= 1'b0;
      frame_stopped_q  <= 1'b0;
      frame_count_q    <= '0;
      frame_chirp_q    <= '0;
      frame_opened_q   <= '0;
      frame_dropped_q  <= '0;
    end else begin
      if (frame_start) begin
        frame_number_q   <= frame_number_next;
        frame_seen_q     <= 1'b1;
        frame_has_desc_q <= desc_take;
        frame_refused_q  <= frame_refused;
        frame_count_q    <= regs_timing_desc_count;
      end
      if (count_end_now) begin
        frame_active_q <= 1'b0;
      end else if (frame_start) begin
        frame_active_q <= desc_take;
      end else if (enable_q && !regs_timing_enable) begin
        frame_active_q <= 1'b0;
      end
      if (frame_start) begin
        frame_stopped_q <= 1'b0;
      end else if (frame_active_q && enable_q && !regs_timing_enable) begin
        frame_stopped_q <= 1'b1;
      end
      frame_chirp_q   <= frame_chirp_next;
      frame_opened_q  <= opened_next;
      frame_dropped_q <= dropped_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_dma_frame_end      <= 1'b0;
      timing_dma_frame_end_info <= '0;
    end else begin
      timing_dma_frame_end      <= frame_end_send | end_release;
      timing_dma_frame_end_info <= end_release ? end_release_info : frame_end_info;
    end
  end

  assign timing_frame_start  = frame_start;
  assign timing_desc_take    = desc_take;
  // The new frame's number already in the cycle of its frame start
  assign timing_frame_number = frame_number_next;

  // ==========================================================================
  // Chirp buffer and estimator, open and close
  // ==========================================================================

  hrs_profile_t open_profile;

  assign open_profile = regs_timing_profiles[chirp_profile_q];

  always_comb begin
    timing_cbuf_open_rec             = '0;
    timing_cbuf_open_rec.frame       = chirp_frame_q;
    timing_cbuf_open_rec.chirp       = chirp_number_q;
    timing_cbuf_open_rec.profile     = chirp_profile_q;
    timing_cbuf_open_rec.samples     = open_profile.samples;
    timing_cbuf_open_rec.log2n       = open_profile.log2n;
    timing_cbuf_open_rec.order       = open_profile.order;
    timing_cbuf_open_rec.basis_bank  = open_profile.basis_bank;
    timing_cbuf_open_rec.window_bank = open_profile.window_bank;
    timing_cbuf_open_rec.bin_first   = open_profile.bin_first;
    timing_cbuf_open_rec.bin_count   = open_profile.bin_count;
    timing_cbuf_open_rec.ref_step    = open_profile.ref_step;
    timing_cbuf_open_rec.curvature   = open_profile.curvature;
    timing_cbuf_open_rec.mit         = open_profile.mit;
  end

  assign timing_cbuf_open        = open_pending_q & ~chirp_dropped_q;
  assign timing_cbuf_open_entry  = chirp_bank_q;
  assign timing_cbuf_open_coef   = regs_timing_seeds[chirp_profile_q];

  // The estimator sees every chirp, dropped ones included
  assign timing_est_open         = open_pending_q;
  assign timing_est_open_dropped = chirp_dropped_q;
  assign timing_est_open_entry   = chirp_bank_q;
  assign timing_est_open_rec     = timing_cbuf_open_rec;
  assign timing_est_open_profile = open_profile;
  assign timing_est_open_seed    = timing_cbuf_open_coef;
  assign timing_est_close_flags  = timing_cbuf_close_flags;

  hrs_chirp_flags_t close_flags;

  always_comb begin
    close_flags                           = '0;
    close_flags.short_flag[N_STREAMS-1:0] = final_short;
    close_flags.long_flag[N_STREAMS-1:0]  = final_long;
    close_flags.misaligned                = |(skew_q | final_tlast);
    close_flags.late                      = |final_late;
    close_flags.timeout                   = timeout_close;
    close_flags.ref_clip                  = ref_clip_q;
    close_flags.clip                      = clip_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_cbuf_close       <= 1'b0;
      timing_cbuf_close_entry <= '0;
      timing_cbuf_close_flags <= '0;
      timing_est_close        <= 1'b0;
    end else begin
      timing_cbuf_close <= close_now & ~chirp_dropped_q;
      timing_est_close  <= close_now;
      if (close_now) begin
        timing_cbuf_close_entry <= chirp_bank_q;
        timing_cbuf_close_flags <= close_flags;
      end
    end
  end

  // ==========================================================================
  // Error records
  // ==========================================================================

  logic          [N_STREAMS-1:0] stray_run_q;
  logic          [N_STREAMS-1:0] wait_run_q;
  logic          [N_STREAMS-1:0] stray_start;
  logic          [N_STREAMS-1:0] wait_start;
  logic          [N_STREAMS-1:0] close_misaligned;
  logic                          close_overrun;
  hrs_err_code_e                 close_drop_code;
  logic          [ STREAM_W+2:0] records_lost;

  assign stray_start      = beat_stray & ~stray_run_q;
  assign wait_start       = ingest_timing_wait & ~wait_run_q;
  assign close_misaligned = skew_q | final_tlast;
  assign close_overrun    = chirp_overrun_q | overrun_now;
  assign close_drop_code  = close_overrun ? ERR_DROPPED : chirp_drop_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_run_q <= '0;
      wait_run_q  <= '0;
    end else begin
      stray_run_q <= chirp_next ? '0 : stray_run_q | beat_stray;
      wait_run_q  <= ingest_timing_wait;
    end
  end

  hrs_chirp_records #(
      .N_STREAMS(N_STREAMS)
  ) u_records (
      .clk              (clk),
      .rst_n            (rst_n),
      .close_valid      (close_now),
      .close_frame      (chirp_frame_q[11:0]),
      .close_chirp      (chirp_number_q[11:0]),
      .close_short      (final_short),
      .close_long       (final_long),
      .close_misaligned (close_misaligned),
      .close_tlast      (~skew_q),
      .close_late       (final_late),
      .close_clip       (clip_q),
      .close_ref_clip   (ref_clip_q),
      .close_drop_code  (close_drop_code),
      .close_overrun    (close_overrun),
      .close_frame_full (chirp_refused_q),
      .close_count      (chirp_count_q),
      .close_timeout    (timeout_close),
      .close_delivered  (delivered_q),
      .close_samples    (samples_now),
      .stray_start      (stray_start),
      .wait_start       (wait_start),
      .event_frame      (frame_number_next[11:0]),
      .event_chirp      (frame_chirp_next[11:0]),
      .records_lost     (records_lost),
      .records_err_valid(timing_regs_err_valid),
      .records_err      (timing_regs_err),
      .records_err_ready(regs_timing_err_ready)
  );

  // ==========================================================================
  // Counters and status
  // ==========================================================================

  function automatic logic [COUNT_W-1:0] count_ones(input logic [N_STREAMS-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      total += COUNT_W'(bits[stream]);
    end
    return total;
  endfunction

  hrs_count_evt_t count_now;
  logic           drop_at_open;
  logic           overrun_count;
  logic           overrun_wait_q;

  // A drop at open and an overrun of the chirp closing in that cycle are two
  // drops in one cycle. The overrun is then counted in the next cycle, in
  // which no stored chirp can be overrun, because the open one was dropped.
  assign drop_at_open  = open_now & open_dropped;
  assign overrun_count = overrun_now | overrun_wait_q;

  always_comb begin
    count_now             = '0;
    count_now.chirps      = open_now;
    count_now.dropped     = drop_at_open | overrun_count;
    count_now.stray       = count_ones(beat_stray);
    count_now.long_beats  = count_ones(beat_long);
    count_now.short_chirp = close_now & |final_short;
    count_now.misaligned  = close_now & |close_misaligned;
    count_now.late        = close_now & |final_late;
    count_now.clip        = clip_in_range;
    count_now.input_wait  = count_ones(ingest_timing_wait);
    count_now.timeout     = close_now & timeout_close;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_wait_q             <= 1'b0;
      timing_regs_count          <= '0;
      timing_regs_irq_dropped    <= 1'b0;
      timing_regs_irq_desc_empty <= 1'b0;
      timing_regs_frame_full     <= 1'b0;
      timing_regs_err_lost       <= '0;
    end else begin
      overrun_wait_q             <= drop_at_open & overrun_count;
      timing_regs_count          <= count_now;
      timing_regs_irq_dropped    <= drop_at_open | overrun_now;
      timing_regs_irq_desc_empty <= frame_start & regs_timing_desc_empty;
      timing_regs_frame_full     <= frame_refused;
      timing_regs_err_lost       <= records_lost;
    end
  end

  assign timing_regs_chirp_open = chirp_open_q;

  // ==========================================================================
  // Table banks claimed at the chirp pulse
  // ==========================================================================

  // The chirp buffer and the estimator show a bank in use from the second
  // cycle after the pulse is taken, so the banks are claimed here before
  // that. A profile copied at a frame start in the same cycle is not active
  // yet, so then both banks are claimed for that cycle.
  logic request_window_bank;
  logic request_basis_bank;

  assign request_window_bank = regs_timing_profiles[profile_s1].window_bank;
  assign request_basis_bank  = regs_timing_profiles[profile_s1].basis_bank;

  always_comb begin
    timing_regs_window_claim = '0;
    timing_regs_basis_claim  = '0;
    if (chirp_request && frame_start) begin
      timing_regs_window_claim = 2'b11;
      timing_regs_basis_claim  = 2'b11;
    end else if (chirp_request) begin
      timing_regs_window_claim[request_window_bank] = 1'b1;
      timing_regs_basis_claim[request_basis_bank]   = 1'b1;
    end
    if (open_pending_q && !chirp_dropped_q) begin
      timing_regs_window_claim[open_profile.window_bank] = 1'b1;
    end
    if (open_pending_q) begin
      timing_regs_basis_claim[open_profile.basis_bank] = 1'b1;
    end
  end

endmodule
