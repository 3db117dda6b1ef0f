// ----------------------------------------------------------------------------
// tb_fe_frontend.sv : ingest, chirp timing and chirp buffer scenarios
// ----------------------------------------------------------------------------

module tb_fe_frontend;
  import hrs_pkg::*;

  localparam int N_STREAMS = 4;
  localparam int N_CHANNELS = 16;
  localparam int N_LANES = 2;
  localparam int LOG2_NMAX = 11;
  localparam int N_GROUPS = N_CHANNELS / N_LANES;
  localparam int SAMPLES = 16;
  localparam int LOG2N = 8;
  localparam int PERIOD = 2;
  localparam int LATE_WINDOW = 8;
  localparam int SKEW_WINDOW = 4;
  localparam int CLOSE_GUARD = 6;
  localparam int CLIP_LEVEL = 30000;
  localparam int FIT_DELAY = 30;
  localparam int WATCHDOG = 1500000;

  logic                                                 clk;
  logic                                                 rst_n;

  // ==========================================================================
  // Device ports
  // ==========================================================================

  logic             [   N_STREAMS-1:0]                  s_axis_tvalid;
  logic             [   N_STREAMS-1:0]                  s_axis_tready;
  logic             [   N_STREAMS-1:0][AXIS_DATA_W-1:0] s_axis_tdata;
  logic             [   N_STREAMS-1:0]                  s_axis_tlast;
  logic                                                 seq_frame_pulse;
  logic                                                 seq_chirp_pulse;
  logic             [             1:0]                  seq_profile;

  logic             [   N_STREAMS-1:0]                  ingest_valid;
  logic             [   N_STREAMS-1:0]                  ingest_last;
  hrs_raw_sample_t  [   N_STREAMS-1:0][ COND_LANES-1:0] ingest_data;
  logic             [   N_STREAMS-1:0][ COND_LANES-1:0] ingest_clip;
  logic             [   N_STREAMS-1:0]                  ingest_wait;

  logic                                                 regs_enable;
  hrs_timing_cfg_t                                      regs_cfg;
  hrs_profile_t     [  N_PROFILES-1:0]                  regs_profiles;
  hrs_coef_t        [  N_PROFILES-1:0]                  regs_seeds;
  logic                                                 regs_parity;
  logic                                                 regs_desc_empty;
  logic                                                 frames_full;
  logic                                                 desc_take;
  logic                                                 irq_frame_full;
  logic             [            15:0]                  regs_desc_count;
  hrs_cond_cfg_t    [             1:0][ COND_LANES-1:0] regs_cond_cfg;

  hrs_beat_tag_t    [   N_STREAMS-1:0]                  timing_tag;
  logic                                                 frame_start;
  logic             [            31:0]                  frame_number;
  logic                                                 cbuf_free;
  logic             [CBUF_ENTRY_W-1:0]                  cbuf_free_entry;
  logic                                                 cbuf_overrun;
  logic                                                 forced_overrun;
  logic                                                 timing_overrun;
  logic                                                 open_valid;
  logic             [CBUF_ENTRY_W-1:0]                  open_entry;
  hrs_chirp_rec_t                                       open_rec;
  hrs_coef_t                                            open_coef;
  logic                                                 close_valid;
  logic             [CBUF_ENTRY_W-1:0]                  close_entry;
  hrs_chirp_flags_t                                     close_flags;
  logic                                                 est_open;
  logic                                                 est_open_dropped;
  logic             [CBUF_ENTRY_W-1:0]                  est_open_entry;
  hrs_chirp_rec_t                                       est_open_rec;
  hrs_profile_t                                         est_open_profile;
  hrs_coef_t                                            est_open_seed;
  logic                                                 est_close;
  hrs_chirp_flags_t                                     est_close_flags;
  logic                                                 frame_end;
  hrs_frame_end_t                                       frame_end_info;
  logic                                                 err_valid;
  hrs_err_rec_t                                         err_rec;
  logic                                                 err_ready;
  logic             [    STREAM_W+2:0]                  err_lost;
  hrs_count_evt_t                                       count_evt;
  logic                                                 irq_dropped;
  logic                                                 irq_desc_empty;
  logic                                                 chirp_open;
  logic             [             1:0]                  window_claim;
  logic             [             1:0]                  basis_claim;

  logic             [   N_STREAMS-1:0]                  cond_valid;
  hrs_cond_sample_t [   N_STREAMS-1:0][   REF_LANE-1:0] cond_data;
  logic             [   N_STREAMS-1:0][   REF_LANE-1:0] cond_clip;
  hrs_beat_tag_t    [   N_STREAMS-1:0]                  cond_tag;
  logic                                                 ref_valid;
  hrs_cond_sample_t                                     ref_data;
  logic                                                 ref_clip;

  logic                                                 fit_valid;
  logic             [CBUF_ENTRY_W-1:0]                  fit_entry;
  hrs_fit_status_t                                      fit_status;
  hrs_coef_t                                            fit_coef;

  logic                                                 be_en;
  logic                                                 be_valid;
  hrs_cond_sample_t [     N_LANES-1:0]                  be_data;
  logic             [     N_LANES-1:0]                  be_clip;
  hrs_block_sb_t                                        be_sb;
  hrs_slot_t        [     N_SLOTS-1:0]                  be_slots;
  logic             [     N_SLOTS-1:0]                  be_slot_valid;
  logic                                                 release_valid;
  logic             [      SLOT_W-1:0]                  release_slot;
  logic             [             2:0]                  entries_used;
  logic             [             1:0]                  window_busy;
  logic             [             1:0]                  basis_busy;
  logic                                                 be_busy;

  // ==========================================================================
  // Devices
  // ==========================================================================

  for (genvar stream = 0; stream < N_STREAMS; stream++) begin : g_stream
    hrs_ingest #(
        .HAS_REF(stream == 0)
    ) u_ingest (
        .clk                (clk),
        .rst_n              (rst_n),
        .s_axis_tvalid      (s_axis_tvalid[stream]),
        .s_axis_tready      (s_axis_tready[stream]),
        .s_axis_tdata       (s_axis_tdata[stream]),
        .s_axis_tlast       (s_axis_tlast[stream]),
        .cfg_clip_level     (regs_cfg.clip_level),
        .ingest_timing_valid(ingest_valid[stream]),
        .ingest_timing_last (ingest_last[stream]),
        .ingest_cond_data   (ingest_data[stream]),
        .ingest_cond_clip   (ingest_clip[stream]),
        .ingest_regs_wait   (ingest_wait[stream])
    );

    if (stream == 0) begin : g_ref
      hrs_condition #(
          .HAS_REF(1'b1)
      ) u_condition (
          .clk           (clk),
          .rst_n         (rst_n),
          .cond_in_valid (ingest_valid[stream]),
          .cond_in_data  (ingest_data[stream]),
          .cond_in_clip  (ingest_clip[stream]),
          .cond_in_tag   (timing_tag[stream]),
          .regs_cond_cfg (regs_cond_cfg),
          .cond_out_valid(cond_valid[stream]),
          .cond_out_data (cond_data[stream]),
          .cond_out_clip (cond_clip[stream]),
          .cond_out_tag  (cond_tag[stream]),
          .cond_ref_valid(ref_valid),
          .cond_ref_data (ref_data),
          .cond_ref_clip (ref_clip)
      );
    end else begin : g_plain
      /* verilator lint_off UNUSEDSIGNAL */
      logic             unused_valid;
      hrs_cond_sample_t unused_data;
      logic             unused_clip;
      /* verilator lint_on UNUSEDSIGNAL */
      hrs_condition #(
          .HAS_REF(1'b0)
      ) u_condition (
          .clk           (clk),
          .rst_n         (rst_n),
          .cond_in_valid (ingest_valid[stream]),
          .cond_in_data  (ingest_data[stream]),
          .cond_in_clip  (ingest_clip[stream]),
          .cond_in_tag   (timing_tag[stream]),
          .regs_cond_cfg (regs_cond_cfg),
          .cond_out_valid(cond_valid[stream]),
          .cond_out_data (cond_data[stream]),
          .cond_out_clip (cond_clip[stream]),
          .cond_out_tag  (cond_tag[stream]),
          .cond_ref_valid(unused_valid),
          .cond_ref_data (unused_data),
          .cond_ref_clip (unused_clip)
      );
    end
  end

  // Chirp timing also takes overruns forced by the testbench, which the
  // chirp buffer does not see, so the chirp keeps its entry and is read.
  assign timing_overrun = cbuf_overrun | forced_overrun;

  hrs_chirp_timing #(
      .N_STREAMS (N_STREAMS),
      .N_CHANNELS(N_CHANNELS),
      .LOG2_NMAX (LOG2_NMAX)
  ) u_timing (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .seq_frame_pulse           (seq_frame_pulse),
      .seq_chirp_pulse           (seq_chirp_pulse),
      .seq_profile               (seq_profile),
      .regs_timing_enable        (regs_enable),
      .regs_timing_cfg           (regs_cfg),
      .regs_timing_profiles      (regs_profiles),
      .regs_timing_seeds         (regs_seeds),
      .regs_timing_parity        (regs_parity),
      .regs_timing_desc_empty    (regs_desc_empty),
      .regs_timing_desc_count    (regs_desc_count),
      .dma_timing_frames_full    (frames_full),
      .ingest_timing_valid       (ingest_valid),
      .ingest_timing_last        (ingest_last),
      .ingest_timing_clip        (ingest_clip),
      .ingest_timing_wait        (ingest_wait),
      .timing_cond_tag           (timing_tag),
      .timing_frame_start        (frame_start),
      .timing_desc_take          (desc_take),
      .timing_frame_number       (frame_number),
      .cbuf_timing_free          (cbuf_free),
      .cbuf_timing_free_entry    (cbuf_free_entry),
      .cbuf_timing_overrun       (timing_overrun),
      .timing_cbuf_open          (open_valid),
      .timing_cbuf_open_entry    (open_entry),
      .timing_cbuf_open_rec      (open_rec),
      .timing_cbuf_open_coef     (open_coef),
      .timing_cbuf_close         (close_valid),
      .timing_cbuf_close_entry   (close_entry),
      .timing_cbuf_close_flags   (close_flags),
      .timing_est_open           (est_open),
      .timing_est_open_dropped   (est_open_dropped),
      .timing_est_open_entry     (est_open_entry),
      .timing_est_open_rec       (est_open_rec),
      .timing_est_open_profile   (est_open_profile),
      .timing_est_open_seed      (est_open_seed),
      .timing_est_close          (est_close),
      .timing_est_close_flags    (est_close_flags),
      .timing_dma_frame_end      (frame_end),
      .timing_dma_frame_end_info (frame_end_info),
      .timing_regs_err_valid     (err_valid),
      .timing_regs_err           (err_rec),
      .regs_timing_err_ready     (err_ready),
      .timing_regs_err_lost      (err_lost),
      .timing_regs_count         (count_evt),
      .timing_regs_irq_dropped   (irq_dropped),
      .timing_regs_irq_desc_empty(irq_desc_empty),
      .timing_regs_frame_full    (irq_frame_full),
      .timing_regs_chirp_open    (chirp_open),
      .timing_regs_window_claim  (window_claim),
      .timing_regs_basis_claim   (basis_claim)
  );

  hrs_chirp_buffer #(
      .N_CHANNELS(N_CHANNELS),
      .N_STREAMS (N_STREAMS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX)
  ) u_cbuf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cond_cbuf_valid        (cond_valid),
      .cond_cbuf_data         (cond_data),
      .cond_cbuf_clip         (cond_clip),
      .cond_cbuf_tag          (cond_tag),
      .timing_cbuf_tag        (timing_tag),
      .timing_cbuf_open       (open_valid),
      .timing_cbuf_open_entry (open_entry),
      .timing_cbuf_open_rec   (open_rec),
      .timing_cbuf_open_coef  (open_coef),
      .timing_cbuf_close      (close_valid),
      .timing_cbuf_close_entry(close_entry),
      .timing_cbuf_close_flags(close_flags),
      .cbuf_timing_free       (cbuf_free),
      .cbuf_timing_free_entry (cbuf_free_entry),
      .cbuf_timing_overrun    (cbuf_overrun),
      .est_cbuf_fit_valid     (fit_valid),
      .est_cbuf_fit_entry     (fit_entry),
      .est_cbuf_fit           (fit_status),
      .est_cbuf_coef          (fit_coef),
      .be_en                  (be_en),
      .cbuf_be_valid          (be_valid),
      .cbuf_be_data           (be_data),
      .cbuf_be_clip           (be_clip),
      .cbuf_be_sb             (be_sb),
      .cbuf_be_slots          (be_slots),
      .cbuf_be_slot_valid     (be_slot_valid),
      .dma_cbuf_release       (release_valid),
      .dma_cbuf_release_slot  (release_slot),
      .cbuf_regs_entries_used (entries_used),
      .cbuf_regs_window_busy  (window_busy),
      .cbuf_regs_basis_busy   (basis_busy),
      .cbuf_regs_be_busy      (be_busy)
  );

  // ==========================================================================
  // Clock, register model and counters
  // ==========================================================================

  int cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_parity <= 1'b0;
    end else if (frame_start) begin
      regs_parity <= ~regs_parity;
    end
  end

  // Active copies load at the frame start, as in the register file. Only
  // fields that chirp timing passes through change, so the estimator's view
  // of a chirp opened in that cycle shows whether it took the new values.
  always @(posedge clk) begin
    if (rst_n && frame_start) begin
      for (int profile = 0; profile < N_PROFILES; profile++) begin
        regs_profiles[profile].jump_limit <= 16'(frame_number) + 16'(profile);
        regs_seeds[profile][0] <= W_FD'(frame_number) * W_FD'(3) + W_FD'(profile);
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // Parity on the tags follows the frame pulse
  always @(posedge clk) begin
    if (rst_n) begin
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        if (ingest_valid[stream] && timing_tag[stream].parity !== (frame_start ? ~regs_parity
                                                                               : regs_parity)) begin
          fail($sformatf("stream %0d tag parity %b", stream, timing_tag[stream].parity));
        end
      end
    end
  end

  // ==========================================================================
  // Sample values and chirp bookkeeping
  // ==========================================================================

  function automatic hrs_raw_sample_t sample_value(input int frame, input int chirp,
                                                   input int channel, input int index);
    hrs_raw_sample_t value;
    value.i = 16'(((frame * 7 + chirp * 13 + channel * 29 + index * 5) % 20000) - 10000);
    value.q = 16'(((frame * 3 + chirp * 17 + channel * 11 + index * 7) % 20000) - 10000);
    return value;
  endfunction

  function automatic longint chirp_key(input int frame, input int chirp);
    return longint'(frame) * 65536 + longint'(chirp);
  endfunction

  // Per chirp, keyed by frame and chirp number
  int              stored_beats   [longint]      [ N_STREAMS];
  int              clip_beat      [longint]      [N_CHANNELS];
  int              chirp_samples  [longint];
  bit              expect_overrun [longint];
  bit              expected_stored[longint];
  hrs_fit_status_t chirp_fit      [longint];
  hrs_coef_t       chirp_coef     [longint];
  int              fit_cycle      [longint];
  int              open_cycle     [longint];
  int              close_cycle    [longint];
  longint          entry_key      [CBUF_ENTRIES];

  task automatic plan_chirp(input int frame, input int chirp, input int samples,
                            input int beats[N_STREAMS], input bit stored, input int clip_channel,
                            input int clip_index);
    longint key;
    key = chirp_key(frame, chirp);
    chirp_samples[key] = samples;
    expected_stored[key] = stored || expect_overrun.exists(key);
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      stored_beats[key][stream] = stored ? (beats[stream] < samples ? beats[stream] : samples) : 0;
    end
    for (int channel = 0; channel < N_CHANNELS; channel++) begin
      clip_beat[key][channel] = channel == clip_channel ? clip_index : -1;
    end
  endtask

  // Chirp exponent from the samples sent, clipped lanes left out
  function automatic int expected_exponent(input longint key, input int frame, input int chirp);
    int peak;
    int bits;
    peak = 0;
    for (int channel = 0; channel < N_CHANNELS; channel++) begin
      for (int index = 0; index < stored_beats[key][channel/REF_LANE]; index++) begin
        hrs_raw_sample_t value;
        if (clip_beat[key][channel] != index) begin
          value = sample_value(frame, chirp, channel, index);
          if ((value.i < 0 ? -int'(value.i) : int'(value.i)) > peak)
            peak = value.i < 0 ? -int'(value.i) : int'(value.i);
          if ((value.q < 0 ? -int'(value.q) : int'(value.q)) > peak)
            peak = value.q < 0 ? -int'(value.q) : int'(value.q);
        end
      end
    end
    bits = 0;
    while ((peak >> bits) != 0) bits++;
    return bits - W_MANT;
  endfunction

  task automatic set_profile(input int profile, input int samples, input int log2n);
    regs_profiles[profile].samples = SAMPLE_W'(samples);
    regs_profiles[profile].log2n   = LOG2N_W'(log2n);
  endtask

  // ==========================================================================
  // Stream drivers
  // ==========================================================================

  logic [N_STREAMS-1:0] drive_valid;
  logic [N_STREAMS-1:0] drive_last;
  logic [N_STREAMS-1:0][AXIS_DATA_W-1:0] drive_data;

  assign s_axis_tvalid = drive_valid;
  assign s_axis_tlast  = drive_last;
  assign s_axis_tdata  = drive_data;

  function automatic logic [AXIS_DATA_W-1:0] beat_data(
      input int stream, input int frame, input int chirp, input int index, input int clip_lane,
      input int clip_index, input bit ref_clip);
    hrs_raw_sample_t [COND_LANES-1:0] lanes;
    for (int lane = 0; lane < REF_LANE; lane++) begin
      lanes[lane] = sample_value(frame, chirp, stream * REF_LANE + lane, index);
      if (lane == clip_lane && index == clip_index) begin
        lanes[lane].i = 16'(CLIP_LEVEL + 5);
      end
    end
    lanes[REF_LANE] = sample_value(frame, chirp, 99, index);
    if (ref_clip && index == 3) begin
      lanes[REF_LANE].q = -16'(CLIP_LEVEL);
    end
    return lanes;
  endfunction

  task automatic send_stream(input int stream, input int frame, input int chirp, input int delay,
                             input int beats, input int last_at, input int clip_lane,
                             input int clip_index, input bit ref_clip, input int period);
    repeat (delay) @(posedge clk);
    for (int index = 0; index < beats; index++) begin
      drive_valid[stream] <= 1'b1;
      drive_last[stream] <= index == last_at;
      drive_data[stream] <= beat_data(stream, frame, chirp, index, clip_lane, clip_index, ref_clip);
      do @(posedge clk); while (!s_axis_tready[stream]);
      // Back-to-back beats keep valid high, with no clear in between
      if (period > 1) begin
        drive_valid[stream] <= 1'b0;
        drive_last[stream]  <= 1'b0;
        repeat (period - 1) @(posedge clk);
      end
    end
    drive_valid[stream] <= 1'b0;
    drive_last[stream]  <= 1'b0;
  endtask

  // Chirp description
  typedef struct {
    int delay[N_STREAMS];
    int beats[N_STREAMS];
    int last_at[N_STREAMS];
    int samples;
    int profile;
    int clip_stream;
    int clip_lane;
    int clip_index;
    bit ref_clip;
    int period;
  } chirp_plan_t;

  function automatic chirp_plan_t sized_chirp(input int samples, input int profile);
    chirp_plan_t plan;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      plan.delay[stream]   = 0;
      plan.beats[stream]   = samples;
      plan.last_at[stream] = samples - 1;
    end
    plan.samples = samples;
    plan.profile = profile;
    plan.clip_stream = -1;
    plan.clip_lane = -1;
    plan.clip_index = -1;
    plan.ref_clip = 1'b0;
    plan.period = PERIOD;
    return plan;
  endfunction

  function automatic chirp_plan_t plain_chirp();
    return sized_chirp(SAMPLES, 1);
  endfunction

  // Pulses go out in the current cycle. Beats start with the pulse.
  task automatic pulse(input bit frame, input bit chirp, input int profile);
    seq_frame_pulse <= frame;
    seq_chirp_pulse <= chirp;
    seq_profile     <= 2'(profile);
    @(posedge clk);
    seq_frame_pulse <= 1'b0;
    seq_chirp_pulse <= 1'b0;
  endtask

  task automatic run_chirp(input int frame, input int chirp, input chirp_plan_t plan,
                           input bit stored, input bit frame_pulse);
    plan_chirp(frame, chirp, plan.samples, plan.beats, stored,
               plan.clip_stream >= 0 ? plan.clip_stream * REF_LANE + plan.clip_lane : -1,
               plan.clip_index);
    // Four streams in this build
    fork
      pulse(frame_pulse, 1'b1, plan.profile);
      send_stream(0, frame, chirp, plan.delay[0], plan.beats[0], plan.last_at[0],
                  plan.clip_stream == 0 ? plan.clip_lane : -1, plan.clip_index, plan.ref_clip,
                  plan.period);
      send_stream(1, frame, chirp, plan.delay[1], plan.beats[1], plan.last_at[1],
                  plan.clip_stream == 1 ? plan.clip_lane : -1, plan.clip_index, 1'b0, plan.period);
      send_stream(2, frame, chirp, plan.delay[2], plan.beats[2], plan.last_at[2],
                  plan.clip_stream == 2 ? plan.clip_lane : -1, plan.clip_index, 1'b0, plan.period);
      send_stream(3, frame, chirp, plan.delay[3], plan.beats[3], plan.last_at[3],
                  plan.clip_stream == 3 ? plan.clip_lane : -1, plan.clip_index, 1'b0, plan.period);
    join
  endtask

  // A run of chirps of S samples with a beat on every clock on every
  // stream. Each chirp pulse meets the first beat of its chirp, so every
  // close and the next open fall in one cycle.
  task automatic burst_stream(input int stream, input int frame, input int first, input int count,
                              input int samples);
    for (int beat = 0; beat < count * samples; beat++) begin
      drive_valid[stream] <= 1'b1;
      drive_last[stream] <= beat % samples == samples - 1;
      drive_data[stream] <= beat_data(
          stream, frame, first + beat / samples, beat % samples, -1, -1, 1'b0
      );
      @(posedge clk);
    end
    drive_valid[stream] <= 1'b0;
    drive_last[stream]  <= 1'b0;
  endtask

  task automatic burst_pulses(input int count, input int samples, input int profile,
                              input bit frame_pulse);
    // The pulse stays high from chirp to chirp when S is 1
    for (int chirp = 0; chirp < count; chirp++) begin
      seq_frame_pulse <= frame_pulse && chirp == 0;
      seq_chirp_pulse <= 1'b1;
      seq_profile     <= 2'(profile);
      @(posedge clk);
      seq_frame_pulse <= 1'b0;
      if (samples > 1) begin
        seq_chirp_pulse <= 1'b0;
        repeat (samples - 1) @(posedge clk);
      end
    end
    seq_chirp_pulse <= 1'b0;
  endtask

  task automatic run_burst(input int frame, input int first, input int count, input int samples,
                           input int profile, input int stored_count, input bit frame_pulse);
    int beats[N_STREAMS];
    for (int stream = 0; stream < N_STREAMS; stream++) beats[stream] = samples;
    for (int chirp = 0; chirp < count; chirp++) begin
      plan_chirp(frame, first + chirp, samples, beats, chirp < stored_count, -1, -1);
    end
    fork
      burst_pulses(count, samples, profile, frame_pulse);
      burst_stream(0, frame, first, count, samples);
      burst_stream(1, frame, first, count, samples);
      burst_stream(2, frame, first, count, samples);
      burst_stream(3, frame, first, count, samples);
    join
  endtask

  // ==========================================================================
  // Estimator model
  // ==========================================================================

  // Every closed entry gets its decision a set delay after the close, in
  // close order and one a cycle, with a fit identity and coefficients of
  // its own.
  typedef struct {
    int     due;
    int     entry;
    longint key;
  } fit_job_t;

  fit_job_t fit_jobs   [$];
  int       fit_delay;
  int       fit_number;

  function automatic hrs_coef_t random_coef();
    hrs_coef_t coef;
    for (int word = 0; word < N_FD; word++) begin
      coef[word] = {$urandom, $urandom};
    end
    return coef;
  endfunction

  always @(posedge clk) begin
    fit_valid <= 1'b0;
    if (!rst_n) begin
      fit_jobs.delete();
    end else begin
      if (close_valid) begin
        fit_job_t job;
        hrs_fit_status_t fit;
        job.due = cycle + fit_delay;
        job.entry = int'(close_entry);
        job.key = entry_key[close_entry];
        fit_number = fit_number == 65535 ? 1 : fit_number + 1;
        fit = '0;
        fit.decision = FIT_ACCEPTED;
        fit.fit_id = FIT_ID_W'(fit_number);
        fit.residual = $urandom;
        fit.rms = 16'($urandom);
        chirp_fit[job.key] = fit;
        chirp_coef[job.key] = random_coef();
        fit_jobs.push_back(job);
      end
      if (fit_jobs.size() > 0 && fit_jobs[0].due <= cycle) begin
        fit_job_t job;
        job = fit_jobs.pop_front();
        fit_valid  <= 1'b1;
        fit_entry  <= CBUF_ENTRY_W'(job.entry);
        fit_status <= chirp_fit[job.key];
        fit_coef   <= chirp_coef[job.key];
        fit_cycle[job.key] = cycle;
      end
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  hrs_err_rec_t     records         [$];
  hrs_chirp_flags_t closes          [$];
  hrs_frame_end_t   frame_ends      [$];
  longint           read_order      [$];
  int               overrun_cycles  [$];
  int               chirps_read;
  int               samples_checked;
  int               take_events;
  int               frame_full_events;
  int               desc_empty_events;
  int               next_entry;

  // Estimator events. A chirp pulse at the ports opens a chirp one cycle
  // later, and the estimator sees the open one cycle after that.
  typedef struct {
    int             cycle;
    hrs_chirp_rec_t rec;
    logic           dropped;
  } est_open_t;

  typedef struct {
    int               cycle;
    hrs_chirp_flags_t flags;
  } est_close_t;

  est_open_t        est_opens          [        $];
  est_close_t       est_closes         [        $];
  hrs_chirp_flags_t dropped_closes     [        $];
  bit               chirp_pulse_d1;
  bit               chirp_pulse_d2;
  int               lost_total;
  int               dropped_events;
  int               irq_dropped_events;
  int               store_count        [N_STREAMS];

  always @(posedge clk) begin
    if (!rst_n) begin
      chirp_pulse_d1 = 1'b0;
      chirp_pulse_d2 = 1'b0;
    end else begin
      if (est_open !== chirp_pulse_d2) begin
        fail($sformatf("estimator open %b, expected %b", est_open, chirp_pulse_d2));
      end
      chirp_pulse_d2 = chirp_pulse_d1 && regs_enable;
      chirp_pulse_d1 = seq_chirp_pulse;
      if (est_open) begin
        longint key;
        key = chirp_key(int'(est_open_rec.frame), int'(est_open_rec.chirp));
        if (est_open_dropped !== !open_valid) begin
          fail($sformatf(
               "estimator open dropped %b with chirp-buffer open %b", est_open_dropped, open_valid
               ));
        end
        if (expected_stored.exists(key) && est_open_dropped == expected_stored[key]) begin
          fail($sformatf(
               "chirp %0d.%0d: estimator open dropped %b",
               est_open_rec.frame,
               est_open_rec.chirp,
               est_open_dropped
               ));
        end
        if (open_valid && est_open_entry !== open_entry) begin
          fail($sformatf("estimator entry %0d, chirp-buffer entry %0d", est_open_entry, open_entry
               ));
        end
        if (est_open_rec !== open_rec) begin
          fail("estimator record differs from the chirp-buffer record");
        end
        if (est_open_profile !== regs_profiles[est_open_rec.profile]) begin
          fail($sformatf(
               "estimator profile not the active one, jump limit %h, expected %h",
               est_open_profile.jump_limit,
               regs_profiles[est_open_rec.profile].jump_limit
               ));
        end
        if (est_open_seed !== regs_seeds[est_open_rec.profile]) begin
          fail("estimator seed not the active one");
        end
        est_opens.push_back('{cycle: cycle, rec: est_open_rec, dropped: est_open_dropped});
      end
      if (est_close) begin
        if (close_valid && est_close_flags !== close_flags) begin
          fail($sformatf("estimator close flags %h, chirp buffer %h", est_close_flags, close_flags
               ));
        end
        if (!close_valid) begin
          dropped_closes.push_back(est_close_flags);
        end
        est_closes.push_back('{cycle: cycle, flags: est_close_flags});
      end
      lost_total += int'(err_lost);
      take_events += int'(desc_take);
      frame_full_events += int'(irq_frame_full);
      desc_empty_events += int'(irq_desc_empty);
      dropped_events += int'(count_evt.dropped);
      irq_dropped_events += int'(irq_dropped);
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        store_count[stream] += int'(ingest_valid[stream] && timing_tag[stream].store);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      next_entry = 0;
      read_order.delete();
    end else begin
      if (err_valid && err_ready) begin
        records.push_back(err_rec);
      end
      if (open_valid) begin
        longint key;
        key = chirp_key(int'(open_rec.frame), int'(open_rec.chirp));
        entry_key[open_entry] = key;
        open_cycle[key] = cycle;
        // Entries are taken in open order
        if (int'(open_entry) != next_entry) begin
          fail($sformatf(
               "chirp %0d.%0d opened in entry %0d, expected %0d",
               open_rec.frame,
               open_rec.chirp,
               open_entry,
               next_entry
               ));
        end
        next_entry = (int'(open_entry) + 1) % CBUF_ENTRIES;
      end
      if (close_valid) begin
        longint key;
        key = entry_key[close_entry];
        closes.push_back(close_flags);
        close_cycle[key] = cycle;
        if (!expect_overrun.exists(key)) begin
          read_order.push_back(key);
        end
      end
      if (frame_end) begin
        frame_ends.push_back(frame_end_info);
      end
      if (cbuf_overrun) begin
        overrun_cycles.push_back(cycle);
      end
    end
  end

  // Back-end read-back, order, gap and slot release
  int read_sample;
  int port_idle;
  int port_last_n;
  bit gap_exact;
  bit gap_armed;
  int release_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_sample <= 0;
      port_idle   <= 1 << 20;
      port_last_n <= 0;
    end else if (be_en && !be_valid) begin
      port_idle <= port_idle + 1;
      if (!gap_exact) gap_armed = 1'b0;
    end else if (be_en && be_valid) begin
      hrs_slot_t slot;
      longint key;
      int sample;
      int size;
      slot = be_slots[be_sb.slot];
      key = chirp_key(int'(slot.rec.frame), int'(slot.rec.chirp));
      size = 1 << int'(slot.rec.log2n);
      sample = be_sb.first ? 0 : read_sample;

      if (!stored_beats.exists(key)) begin
        fail($sformatf("read of unknown chirp %0d.%0d", slot.rec.frame, slot.rec.chirp));
      end else begin
        // First sample of a chirp: order, fit, slot and gap
        if (be_sb.first && be_sb.group == '0) begin
          int gap;
          int exponent;
          if (read_order.size() == 0) begin
            fail($sformatf("chirp %0d.%0d read, none closed", slot.rec.frame, slot.rec.chirp));
          end else if (read_order[0] != key) begin
            fail($sformatf("chirp %0d.%0d read out of close order", slot.rec.frame, slot.rec.chirp
                 ));
            void'(read_order.pop_front());
          end else begin
            void'(read_order.pop_front());
          end
          if (expect_overrun.exists(key)) begin
            fail($sformatf("overrun chirp %0d.%0d read", slot.rec.frame, slot.rec.chirp));
          end
          if (!fit_cycle.exists(key) || fit_cycle[key] >= cycle) begin
            fail($sformatf("chirp %0d.%0d read before its fit", slot.rec.frame, slot.rec.chirp));
          end
          if (slot.fit !== chirp_fit[key] || slot.coef !== chirp_coef[key]) begin
            fail($sformatf(
                 "chirp %0d.%0d slot fit or coefficients differ from its decision",
                 slot.rec.frame,
                 slot.rec.chirp
                 ));
          end
          exponent = expected_exponent(key, int'(slot.rec.frame), int'(slot.rec.chirp));
          if (int'(slot.exp_chirp) != exponent || int'(be_sb.exponent) != exponent) begin
            fail($sformatf(
                 "chirp %0d.%0d exponent %0d, expected %0d",
                 slot.rec.frame,
                 slot.rec.chirp,
                 slot.exp_chirp,
                 exponent
                 ));
          end
          gap = port_last_n > size ? 3 * (port_last_n - size) : 0;
          if (port_idle < gap || (gap_armed && port_idle != gap)) begin
            fail($sformatf(
                 "chirp of N %0d after N %0d: %0d idle advances, expected %0d%s",
                 size,
                 port_last_n,
                 port_idle,
                 gap,
                 gap_armed ? "" : " or more"
                 ));
          end
        end

        if (be_sb.fit_id !== chirp_fit[key].fit_id) begin
          fail($sformatf("block fit identity %0d, expected %0d", be_sb.fit_id, chirp_fit[key].fit_id
               ));
        end

        for (int lane = 0; lane < N_LANES; lane++) begin
          int channel;
          hrs_raw_sample_t sent;
          hrs_cond_sample_t expected;
          logic expected_clip;
          channel = int'(be_sb.group) * N_LANES + lane;
          sent = sample_value(int'(slot.rec.frame), int'(slot.rec.chirp), channel, sample);
          expected_clip = clip_beat[key][channel] == sample;
          if (expected_clip) begin
            sent.i = 16'(CLIP_LEVEL + 5);
          end
          expected.i = W_COND'(sent.i);
          expected.q = W_COND'(sent.q);
          if (sample >= stored_beats[key][channel/REF_LANE]) begin
            expected = '0;
            expected_clip = 1'b0;
          end
          if (be_data[lane] !== expected || be_clip[lane] !== expected_clip) begin
            fail($sformatf(
                 "chirp %0d.%0d channel %0d sample %0d: %h clip %b, expected %h clip %b",
                 slot.rec.frame,
                 slot.rec.chirp,
                 channel,
                 sample,
                 be_data[lane],
                 be_clip[lane],
                 expected,
                 expected_clip
                 ));
          end
        end
        samples_checked += N_LANES;
      end
      if (be_sb.last != (sample == size - 1)) begin
        fail($sformatf("block end flag at sample %0d", sample));
      end
      read_sample <= sample + 1;
      port_idle   <= 0;
      if (be_sb.last && be_sb.chirp_last) begin
        chirps_read++;
        // The exact gap is checked only between chirps that were both
        // ready before the first of them ended
        gap_armed = gap_exact;
        port_last_n <= size;
        release_queue.push_back(int'(be_sb.slot));
      end
    end
  end

  always @(posedge clk) begin
    release_valid <= 1'b0;
    if (!rst_n) begin
      release_queue.delete();
    end else if (release_queue.size() > 0 && ($urandom % 4) == 0) begin
      release_valid <= 1'b1;
      release_slot  <= SLOT_W'(release_queue.pop_front());
    end
  end

  bit be_hold;

  always @(posedge clk) begin
    be_en <= !be_hold && ($urandom % 10) != 0;
  end

  // ==========================================================================
  // Expectations
  // ==========================================================================

  function automatic hrs_err_rec_t record(input hrs_err_code_e code, input int frame,
                                          input int chirp, input int source, input int detail);
    hrs_err_rec_t rec;
    rec.code   = code;
    rec.frame  = 12'(frame);
    rec.chirp  = 12'(chirp);
    rec.source = CHANNEL_W'(source);
    rec.detail = 32'(detail);
    return rec;
  endfunction

  task automatic check_records(input string name, input hrs_err_rec_t expected[$]);
    if (records.size() != expected.size()) begin
      fail($sformatf("%s: %0d records, expected %0d", name, records.size(), expected.size()));
      foreach (records[index]) begin
        $display("  got code %0d frame %0d chirp %0d source %0d detail %h", records[index].code,
                 records[index].frame, records[index].chirp, records[index].source,
                 records[index].detail);
      end
    end else begin
      foreach (expected[index]) begin
        if (records[index] !== expected[index]) begin
          fail($sformatf(
               "%s: record %0d code %0d frame %0d chirp %0d source %0d detail %h, expected code %0d frame %0d chirp %0d source %0d detail %h",
               name,
               index,
               records[index].code,
               records[index].frame,
               records[index].chirp,
               records[index].source,
               records[index].detail,
               expected[index].code,
               expected[index].frame,
               expected[index].chirp,
               expected[index].source,
               expected[index].detail
               ));
        end
      end
    end
    records.delete();
  endtask

  task automatic check_close(input string name, input hrs_chirp_flags_t expected);
    if (closes.size() == 0) begin
      fail($sformatf("%s: no close", name));
    end else begin
      hrs_chirp_flags_t flags;
      flags = closes.pop_front();
      if (flags !== expected) begin
        fail($sformatf("%s: flags %h, expected %h", name, flags, expected));
      end
    end
  endtask

  task automatic check_no_flags(input string name, input int count);
    for (int index = 0; index < count; index++) begin
      check_close($sformatf("%s %0d", name, index), '0);
    end
    if (closes.size() != 0) begin
      fail($sformatf("%s: %0d closes more than expected", name, closes.size()));
      closes.delete();
    end
  endtask

  task automatic check_frame_end(input string name, input int frame, input int opened,
                                 input int dropped);
    if (frame_ends.size() == 0) begin
      fail($sformatf("%s: no frame end", name));
    end else begin
      hrs_frame_end_t info;
      info = frame_ends.pop_front();
      if (info.frame != 32'(frame) || info.opened != 16'(opened) || info.dropped != 16'(dropped))
      begin
        fail($sformatf(
             "%s: frame end %0d opened %0d dropped %0d, expected %0d %0d %0d",
             name,
             info.frame,
             info.opened,
             info.dropped,
             frame,
             opened,
             dropped
             ));
      end
    end
  endtask

  task automatic check_entries(input string name, input int used);
    if (int'(entries_used) != used) begin
      fail($sformatf("%s: %0d entries in use, expected %0d", name, entries_used, used));
    end
  endtask

  task automatic check_dropped_close(input string name, input hrs_chirp_flags_t expected);
    if (dropped_closes.size() == 0) begin
      fail($sformatf("%s: no estimator close of a dropped chirp", name));
    end else begin
      hrs_chirp_flags_t flags;
      flags = dropped_closes.pop_front();
      if (flags !== expected) begin
        fail($sformatf("%s: estimator flags %h, expected %h", name, flags, expected));
      end
    end
  endtask

  // One-cycle overrun pulse, seen by chirp timing in the current cycle
  task automatic overrun_pulse();
    forced_overrun <= 1'b1;
    @(posedge clk);
    forced_overrun <= 1'b0;
  endtask

  task automatic clear_store_count();
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      store_count[stream] = 0;
    end
  endtask

  task automatic check_store_count(input string name, input int expected);
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (store_count[stream] != expected) begin
        fail($sformatf(
             "%s: stream %0d stored %0d beats, expected %0d",
             name,
             stream,
             store_count[stream],
             expected
             ));
      end
    end
  endtask

  task automatic set_stored(input int frame, input int chirp, input int beats);
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      stored_beats[chirp_key(frame, chirp)][stream] = beats;
    end
  endtask

  task automatic settle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while ((entries_used != '0 || be_busy || release_queue.size() > 0 || fit_jobs.size() > 0)
           && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100000) begin
      fail("chirp buffer did not drain");
    end
    settle(20);
  endtask

  task automatic wait_chirp_closed();
    while (chirp_open) @(posedge clk);
    settle(2);
  endtask

  function automatic hrs_chirp_flags_t no_flags();
    return '0;
  endfunction

  // ==========================================================================
  // Set-up
  // ==========================================================================

  function automatic hrs_cond_cfg_t identity_cfg();
    hrs_cond_cfg_t cfg;
    cfg = '0;
    cfg.a = 18'sd65536;
    cfg.d = 18'sd65536;
    cfg.gr = 18'sd65536;
    return cfg;
  endfunction

  task automatic apply_reset();
    rst_n <= 1'b0;
    settle(3);
    rst_n <= 1'b1;
    settle(2);
  endtask

  // ==========================================================================
  // Scenarios of the flags and the drops at open
  // ==========================================================================

  int frame;
  int expected_reads;

  task automatic flag_scenarios();
    hrs_err_rec_t     expected[$];
    hrs_chirp_flags_t flags;
    chirp_plan_t      plan;

    // Normal chirp, frame and chirp pulse in one cycle
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd20;
    run_chirp(frame, 0, plain_chirp(), 1'b1, 1'b1);
    settle(40);
    check_close("normal", no_flags());
    expected = {};
    check_records("normal", expected);
    if (frame_number != 32'(frame)) fail($sformatf("frame number %0d", frame_number));
    drain();

    // Short stream, closed by the next chirp pulse while open
    plan = plain_chirp();
    plan.beats[1] = SAMPLES - 3;
    plan.last_at[1] = -1;
    run_chirp(frame, 1, plan, 1'b1, 1'b0);
    settle(10);
    run_chirp(frame, 2, plain_chirp(), 1'b1, 1'b0);
    settle(40);
    flags = '0;
    flags.short_flag[1] = 1'b1;
    check_close("short", flags);
    check_close("after short", no_flags());
    expected = {record(ERR_SHORT, frame, 1, 1, SAMPLES - 3)};
    check_records("short", expected);
    drain();

    // Uniformly long chirp, closed by the guard, then stray beats. One beat
    // a cycle, so every guard cycle holds exactly one long beat.
    plan = plain_chirp();
    plan.period = 1;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      plan.beats[stream] = SAMPLES + CLOSE_GUARD + 3;
    end
    run_chirp(frame, 3, plan, 1'b1, 1'b0);
    settle(40);
    flags = '0;
    flags.long_flag = 4'hF;
    check_close("long", flags);
    expected = {};
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      expected.push_back(record(ERR_LONG, frame, 3, stream, CLOSE_GUARD));
    end
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      expected.push_back(record(ERR_STRAY, frame, 4, stream, 0));
    end
    check_records("long", expected);
    drain();

    // Skew on stream 2, tlast early on stream 3
    plan = plain_chirp();
    plan.delay[2] = 8;
    plan.last_at[3] = SAMPLES - 2;
    run_chirp(frame, 4, plan, 1'b1, 1'b0);
    settle(40);
    flags = '0;
    flags.misaligned = 1'b1;
    check_close("misaligned", flags);
    expected = {record(ERR_MISALIGNED, frame, 4, 2, 0), record(ERR_MISALIGNED, frame, 4, 3, 1)};
    check_records("misaligned", expected);
    drain();

    // Late stream 0, which is also skewed
    plan = plain_chirp();
    plan.delay[0] = LATE_WINDOW + 4;
    run_chirp(frame, 5, plan, 1'b1, 1'b0);
    settle(40);
    flags = '0;
    flags.misaligned = 1'b1;
    flags.late = 1'b1;
    check_close("late", flags);
    expected = {record(ERR_MISALIGNED, frame, 5, 0, 0), record(ERR_LATE, frame, 5, 0, 0)};
    check_records("late", expected);
    drain();

    // Clipped channel 6 and reference
    plan = plain_chirp();
    plan.clip_stream = 1;
    plan.clip_lane = 2;
    plan.clip_index = 5;
    plan.ref_clip = 1'b1;
    run_chirp(frame, 6, plan, 1'b1, 1'b0);
    settle(40);
    flags = '0;
    flags.clip[6] = 1'b1;
    flags.ref_clip = 1'b1;
    check_close("clip", flags);
    expected = {record(ERR_CLIP, frame, 6, 0, 32'h1_0040)};
    check_records("clip", expected);
    drain();

    // No free entry: the fifth of five quick chirps
    for (int chirp = 7; chirp < 12; chirp++) begin
      run_chirp(frame, chirp, plain_chirp(), chirp < 11, 1'b0);
      settle(30);
      if (chirp == 10) begin
        check_entries("four quick chirps", 4);
        if (cbuf_free) fail("an entry is offered while four are in use");
      end
    end
    settle(40);
    check_no_flags("quick chirp", 4);
    expected = {record(ERR_DROPPED, frame, 11, 0, 0)};
    check_records("no entry", expected);
    check_dropped_close("no entry", no_flags());
    drain();
    expected_reads += 11;

    // Over count: frame of one chirp
    regs_desc_count <= 16'd1;
    run_chirp(frame + 1, 0, plain_chirp(), 1'b1, 1'b1);
    check_frame_end("previous frame", frame, 12, 1);
    frame++;
    settle(10);
    check_frame_end("count reached", frame, 1, 0);
    settle(30);
    run_chirp(frame, 1, plain_chirp(), 1'b0, 1'b0);
    settle(40);
    check_close("over count", no_flags());
    expected = {record(ERR_OVER_COUNT, frame, 1, 0, 1)};
    check_records("over count", expected);
    check_dropped_close("over count", no_flags());
    drain();
    expected_reads += 1;

    // No descriptor
    regs_desc_empty <= 1'b1;
    run_chirp(frame + 1, 0, plain_chirp(), 1'b0, 1'b1);
    frame++;
    settle(40);
    expected = {record(ERR_NO_DESC, frame, 0, 0, 0)};
    check_records("no descriptor", expected);
    check_dropped_close("no descriptor", no_flags());
    if (frame_ends.size() != 0) fail("frame end for a frame without descriptor");
    drain();

    // Two frame pulses in a row, then a chirp
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd4;
    pulse(1'b1, 1'b0, 1);
    pulse(1'b1, 1'b0, 1);
    frame += 2;
    run_chirp(frame, 0, plain_chirp(), 1'b1, 1'b0);
    settle(40);
    check_frame_end("empty frame", frame - 1, 0, 0);
    check_close("after two frames", no_flags());
    expected = {};
    check_records("two frames", expected);
    if (frame_number != 32'(frame))
      fail($sformatf("frame number %0d, expected %0d", frame_number, frame));
    drain();
    expected_reads += 1;
  endtask

  // ==========================================================================
  // Scenarios of the pool
  // ==========================================================================

  // A new frame of 100 chirps for each scenario; the previous frame's end
  // is checked with its counts
  task automatic announce(input string name);
    $display("cycle %0d: %s", cycle, name);
  endtask

  task automatic new_frame(input int opened, input int dropped);
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd100;
    pulse(1'b1, 1'b0, 0);
    settle(4);
    check_frame_end("frame of the last scenario", frame, opened, dropped);
    frame++;
    settle(4);
  endtask

  task automatic pool_scenarios();
    hrs_err_rec_t expected[$];
    chirp_plan_t  plan;

    announce("parity");
    // Cycle-parity port: one beat per clock on four skewed streams, four
    // chirps of 1,000 samples held at once
    new_frame(1, 0);
    set_profile(2, 1000, 10);
    for (int chirp = 0; chirp < 4; chirp++) begin
      plan = sized_chirp(1000, 2);
      plan.period = 1;
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        plan.delay[stream] = (stream + chirp) % SKEW_WINDOW;
      end
      run_chirp(frame, chirp, plan, 1'b1, 1'b0);
      wait_chirp_closed();
    end
    check_entries("four long chirps", 4);
    settle(40);
    check_no_flags("parity", 4);
    expected = {};
    check_records("parity", expected);
    drain();
    expected_reads += 4;

    announce("ring");
    // Ring: sizes of 101 to 500 samples, odd and even, until the pointers
    // have wrapped several times. A chirp goes once at most one other holds
    // room, so none overruns.
    new_frame(4, 0);
    for (int chirp = 0; chirp < 12; chirp++) begin
      int samples;
      samples = 101 + int'($urandom % 400);
      while (entries_used > 1) @(posedge clk);
      wait_chirp_closed();
      set_profile(2, samples, 9);
      plan = sized_chirp(samples, 2);
      plan.period = 1 + int'($urandom % 2);
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        plan.delay[stream] = int'($urandom % SKEW_WINDOW);
      end
      run_chirp(frame, chirp, plan, 1'b1, 1'b0);
    end
    wait_chirp_closed();
    settle(40);
    check_no_flags("ring", 12);
    expected = {};
    check_records("ring", expected);
    drain();
    expected_reads += 12;

    announce("odd burst");
    // S odd, close and open in one cycle with a beat on every clock. Four
    // chirps take the entries and the last two find none.
    new_frame(12, 0);
    set_profile(3, 15, 8);
    run_burst(frame, 0, 6, 15, 3, 4, 1'b0);
    wait_chirp_closed();
    settle(40);
    check_no_flags("odd burst", 4);
    expected = {record(ERR_DROPPED, frame, 4, 0, 0), record(ERR_DROPPED, frame, 5, 0, 0)};
    check_records("odd burst", expected);
    drain();
    expected_reads += 4;

    announce("one-sample burst");
    // S = 1 at the shortest spacing, a chirp pulse on every clock
    set_profile(3, 1, 8);
    run_burst(frame, 6, 6, 1, 3, 4, 1'b0);
    wait_chirp_closed();
    settle(40);
    check_no_flags("one-sample burst", 4);
    expected = {record(ERR_DROPPED, frame, 10, 0, 0), record(ERR_DROPPED, frame, 11, 0, 0)};
    check_records("one-sample burst", expected);
    drain();
    expected_reads += 4;

    announce("fit wait");
    // Read waits for the fit: a decision 1,500 cycles after the close
    new_frame(12, 4);
    fit_delay = 1500;
    set_profile(2, 300, 9);
    run_chirp(frame, 0, sized_chirp(300, 2), 1'b1, 1'b0);
    wait_chirp_closed();
    settle(1000);
    if (be_busy) fail("read started before the fit");
    drain();
    fit_delay = FIT_DELAY;
    check_no_flags("fit wait", 1);
    expected_reads += 1;

    announce("gap");
    // Gap: N of 512, 256, 512 and 256 captured while the back end is
    // stalled, then read. The idle advances between chirps must be exactly
    // 3 (N1 - N2), or none when N grows. A fifth chirp finds no entry.
    new_frame(1, 0);
    be_hold = 1'b1;
    set_profile(2, 512, 9);
    set_profile(3, 256, 8);
    for (int chirp = 0; chirp < 5; chirp++) begin
      plan = sized_chirp(chirp % 2 == 0 ? 512 : 256, chirp % 2 == 0 ? 2 : 3);
      plan.period = 1;
      run_chirp(frame, chirp, plan, chirp < 4, 1'b0);
      wait_chirp_closed();
    end
    settle(100);
    check_entries("gap chirps held", 4);
    gap_exact = 1'b1;
    be_hold   = 1'b0;
    drain();
    gap_exact = 1'b0;
    check_no_flags("gap", 4);
    expected = {record(ERR_DROPPED, frame, 4, 0, 0)};
    check_records("gap", expected);
    expected_reads += 4;
    new_frame(5, 1);
  endtask

  // ==========================================================================
  // Overruns forced on chirp timing
  // ==========================================================================

  // The chirp buffer's own overrun is covered by the overrun scenario. Here
  // the testbench raises the pulse at chosen cycles. Beat k of a chirp reaches chirp timing 2k cycles after the open, so an
  // overrun seen OVERRUN_AT cycles after the open keeps beats 0 to
  // OVERRUN_AT / 2 and discards the later ones.
  localparam int OVERRUN_AT = 9;
  localparam int OVERRUN_KEPT = OVERRUN_AT / 2 + 1;

  task automatic check_drop_events(input string name, input int dropped_before, input int dropped,
                                   input int irq_before, input int irqs);
    if (dropped_events - dropped_before != dropped) begin
      fail($sformatf(
           "%s: %0d drops counted, expected %0d", name, dropped_events - dropped_before, dropped));
    end
    if (irq_dropped_events - irq_before != irqs) begin
      fail($sformatf(
           "%s: %0d DROPPED interrupt events, expected %0d",
           name,
           irq_dropped_events - irq_before,
           irqs
           ));
    end
  endtask

  task automatic forced_overrun_scenarios(ref int frame);
    hrs_err_rec_t     expected       [$];
    hrs_chirp_flags_t flags;
    chirp_plan_t      plan;
    int               dropped_before;
    int               irq_before;
    int               close_cycle;
    int               open_cycle;

    // Overrun in the middle of a stored chirp, which then closes normally
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd20;
    dropped_before = dropped_events;
    irq_before = irq_dropped_events;
    clear_store_count();
    fork
      run_chirp(frame + 1, 0, plain_chirp(), 1'b1, 1'b1);
      begin
        settle(OVERRUN_AT + 1);
        overrun_pulse();
        set_stored(frame + 1, 0, OVERRUN_KEPT);
      end
    join
    frame++;
    settle(30);
    check_frame_end("frame before the overruns", frame - 1, 0, 0);
    check_close("overrun", no_flags());
    check_store_count("overrun", OVERRUN_KEPT);
    expected = {record(ERR_DROPPED, frame, 0, 0, 1)};
    check_records("overrun", expected);
    check_drop_events("overrun", dropped_before, 1, irq_before, 1);

    // Overrun in the close cycle of a short chirp. Three chirps wait in a
    // stalled back end, so the chirp pulse that closes the short chirp opens
    // a chirp that finds no free entry, and two drops meet in one cycle. The
    // short chirp's records keep code order.
    drain();
    be_hold = 1'b1;
    for (int chirp = 1; chirp < 4; chirp++) begin
      run_chirp(frame, chirp, plain_chirp(), 1'b1, 1'b0);
      wait_chirp_closed();
    end
    check_no_flags("chirps before the short chirp", 3);
    plan = plain_chirp();
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      plan.beats[stream]   = 6;
      plan.last_at[stream] = -1;
    end
    dropped_before = dropped_events;
    irq_before = irq_dropped_events;
    clear_store_count();
    run_chirp(frame, 4, plan, 1'b1, 1'b0);
    fork
      run_chirp(frame, 5, plain_chirp(), 1'b0, 1'b0);
      begin
        @(posedge clk);
        overrun_pulse();
      end
    join
    settle(40);
    flags = '0;
    flags.short_flag = 4'hF;
    check_close("overrun at close", flags);
    check_dropped_close("no entry beside an overrun", no_flags());
    check_store_count("overrun at close", 6);
    expected = {};
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      expected.push_back(record(ERR_SHORT, frame, 4, stream, 6));
    end
    expected.push_back(record(ERR_DROPPED, frame, 4, 0, 1));
    expected.push_back(record(ERR_DROPPED, frame, 5, 0, 0));
    check_records("overrun at close", expected);
    check_drop_events("overrun at close", dropped_before, 2, irq_before, 1);

    // The estimator sees the close and the next open in the same cycle
    close_cycle = -1;
    open_cycle  = -2;
    foreach (est_closes[index]) begin
      if (est_closes[index].flags.short_flag == 4'hF) close_cycle = est_closes[index].cycle;
    end
    foreach (est_opens[index]) begin
      if (est_opens[index].rec.frame == 32'(frame) && est_opens[index].rec.chirp == 16'd5) begin
        open_cycle = est_opens[index].cycle;
        if (!est_opens[index].dropped) fail("chirp without an entry not dropped for the estimator");
      end
    end
    if (close_cycle != open_cycle) begin
      fail($sformatf("estimator close in cycle %0d, next open in cycle %0d", close_cycle, open_cycle
           ));
    end
    be_hold = 1'b0;
    drain();

    // The chirp that reaches COUNT holds its frame's end until its overrun
    regs_desc_count <= 16'd1;
    dropped_before = dropped_events;
    irq_before = irq_dropped_events;
    clear_store_count();
    fork
      run_chirp(frame + 1, 0, plain_chirp(), 1'b1, 1'b1);
      begin
        settle(6);
        check_frame_end("frame of the overruns", frame, 6, 3);
        if (frame_ends.size() != 0) begin
          fail("COUNT end sent while its stored chirp could still be dropped");
        end
        settle(OVERRUN_AT - 5);
        overrun_pulse();
        set_stored(frame + 1, 0, OVERRUN_KEPT);
        settle(2);
        check_frame_end("COUNT end after the overrun", frame + 1, 1, 1);
      end
    join
    frame++;
    settle(40);
    check_close("overrun of the last chirp", no_flags());
    check_store_count("overrun of the last chirp", OVERRUN_KEPT);
    expected = {record(ERR_DROPPED, frame, 0, 0, 1)};
    check_records("overrun of the last chirp", expected);
    check_drop_events("overrun of the last chirp", dropped_before, 1, irq_before, 1);
    drain();

    // ENABLE falls during a stored chirp, which is then overrun
    regs_desc_count <= 16'd5;
    dropped_before = dropped_events;
    irq_before = irq_dropped_events;
    clear_store_count();
    fork
      run_chirp(frame + 1, 0, plain_chirp(), 1'b1, 1'b1);
      begin
        settle(8);
        regs_enable <= 1'b0;
        settle(4);
        if (frame_ends.size() != 0) begin
          fail("end of a disabled frame sent while its stored chirp could still be dropped");
        end
        overrun_pulse();
        set_stored(frame + 1, 0, 6);
        settle(2);
        check_frame_end("ENABLE end after the overrun", frame + 1, 1, 1);
      end
    join
    frame++;
    settle(40);
    check_close("overrun after ENABLE fell", no_flags());
    check_store_count("overrun after ENABLE fell", 6);
    expected = {record(ERR_DROPPED, frame, 0, 0, 1)};
    check_records("overrun after ENABLE fell", expected);
    check_drop_events("overrun after ENABLE fell", dropped_before, 1, irq_before, 1);
    regs_enable <= 1'b1;
    drain();
    if (est_opens.size() != 8 || est_closes.size() != 8) begin
      fail($sformatf(
           "overruns: %0d estimator opens and %0d closes, expected 8 each",
           est_opens.size(),
           est_closes.size()
           ));
    end
    est_opens.delete();
    est_closes.delete();
    expected_reads += 7;
  endtask

  // ==========================================================================
  // Record storm
  // ==========================================================================

  // S = 1 and a chirp every five cycles, each closed by the timeout with
  // ten records, and a stray beat between chirps. Records arrive faster than
  // the log takes them, so whole chirps are lost and reported.
  localparam int STORM_CHIRPS = 24;
  localparam int STORM_RECORDS = 10;

  typedef hrs_err_rec_t record_list_t[$];

  function automatic record_list_t storm_records(input int frame, input int chirp);
    record_list_t expected;
    expected = {};
    for (int stream = 1; stream < N_STREAMS; stream++) begin
      expected.push_back(record(ERR_SHORT, frame, chirp, stream, 0));
    end
    expected.push_back(record(ERR_LONG, frame, chirp, 0, 1));
    for (int stream = 1; stream < N_STREAMS; stream++) begin
      expected.push_back(record(ERR_LATE, frame, chirp, stream, 0));
    end
    expected.push_back(record(ERR_CLIP, frame, chirp, 0, 1));
    expected.push_back(record(ERR_NO_DESC, frame, chirp, 0, 0));
    expected.push_back(record(ERR_TIMEOUT, frame, chirp, 0, 0));
    return expected;
  endfunction

  task automatic scenario_storm(ref int frame);
    hrs_err_rec_t     expected    [$];
    hrs_chirp_flags_t flags;
    hrs_timing_cfg_t  saved_cfg;
    int               lost_before;
    int               lost;
    int               sets;
    int               strays;
    int               index;
    int               last_chirp;

    saved_cfg = regs_cfg;
    regs_cfg.late_window <= 16'd1;
    regs_cfg.close_timeout <= 24'd3;
    regs_profiles[1].samples <= SAMPLE_W'(1);
    regs_desc_empty <= 1'b1;
    settle(2);
    pulse(1'b1, 1'b0, 1);
    frame++;
    settle(4);
    lost_before = lost_total;
    for (int chirp = 0; chirp < STORM_CHIRPS; chirp++) begin
      fork
        pulse(1'b0, 1'b1, 1);
        send_stream(0, frame, chirp, 0, 2, 0, 0, 0, 1'b0, 1);
        send_stream(3, frame, chirp, 4, 1, -1, -1, -1, 1'b0, 1);
      join
    end
    settle(400);

    // Whole chirps in close order, strays after them
    sets = 0;
    strays = 0;
    index = 0;
    last_chirp = -1;
    while (index < records.size()) begin
      if (records[index].code == ERR_STRAY) begin
        if (records[index].frame != 12'(frame) || records[index].source != CHANNEL_W'(3) ||
            records[index].detail != '0 || records[index].chirp > 12'(STORM_CHIRPS)) begin
          fail($sformatf(
               "storm: stray record chirp %0d source %0d",
               records[index].chirp,
               records[index].source
               ));
        end
        strays++;
        index++;
      end else begin
        int chirp;
        chirp = int'(records[index].chirp);
        if (chirp <= last_chirp || chirp >= STORM_CHIRPS) begin
          fail($sformatf("storm: records of chirp %0d after chirp %0d", chirp, last_chirp));
        end
        expected = storm_records(frame, chirp);
        foreach (expected[k]) begin
          if (index + k >= records.size() || records[index+k] !== expected[k]) begin
            fail($sformatf(
                 "storm: chirp %0d record %0d code %0d, expected code %0d",
                 chirp,
                 k,
                 index + k < records.size() ? records[index+k].code : 0,
                 expected[k].code
                 ));
          end
        end
        index += STORM_RECORDS;
        sets++;
        last_chirp = chirp;
      end
    end
    records.delete();
    lost = lost_total - lost_before;
    $display("storm: %0d of %0d chirps logged, %0d stray records, %0d records reported lost", sets,
             STORM_CHIRPS, strays, lost);
    if (lost != STORM_RECORDS * (STORM_CHIRPS - sets) + STORM_CHIRPS - strays) begin
      fail($sformatf(
           "storm: %0d records reported lost, expected %0d",
           lost,
           STORM_RECORDS * (STORM_CHIRPS - sets) + STORM_CHIRPS - strays
           ));
    end
    if (sets < 4 || sets == STORM_CHIRPS) begin
      fail($sformatf("storm: %0d chirps logged, the queue did not overflow as planned", sets));
    end

    // Every chirp reaches the estimator, dropped and with its flags
    flags = '0;
    flags.short_flag = 4'b1110;
    flags.long_flag = 4'b0001;
    flags.late = 1'b1;
    flags.timeout = 1'b1;
    flags.clip[0] = 1'b1;
    if (dropped_closes.size() != STORM_CHIRPS || est_opens.size() != STORM_CHIRPS) begin
      fail($sformatf(
           "storm: %0d estimator opens and %0d closes of dropped chirps",
           est_opens.size(),
           dropped_closes.size()
           ));
    end
    while (dropped_closes.size() > 0) check_dropped_close("storm", flags);
    est_opens.delete();
    est_closes.delete();

    regs_cfg <= saved_cfg;
    regs_profiles[1].samples <= SAMPLE_W'(SAMPLES);
    settle(4);
  endtask

  // ==========================================================================
  // Overrun: 2,047 + 1 + 2,047 samples
  // ==========================================================================

  task automatic overrun_scenario();
    hrs_err_rec_t expected[$];

    // The back end is stalled, so the first chirp keeps its 1,024 words.
    // The third needs word 2,049 at its last sample and is dropped whole.
    // The fourth then fits exactly into the 1,023 words left, which it
    // could not if the overrun chirp still held its words. The fifth finds
    // no entry.
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd100;
    set_profile(0, 2047, 11);
    set_profile(2, 1, 11);
    set_profile(3, 2046, 11);
    be_hold = 1'b1;
    expect_overrun[chirp_key(frame, 2)] = 1'b1;
    overrun_cycles.delete();
    for (int chirp = 0; chirp < 5; chirp++) begin
      chirp_plan_t plan;
      int samples;
      int profile;
      samples = chirp == 1 || chirp == 4 ? 1 : chirp == 3 ? 2046 : 2047;
      profile = chirp == 1 || chirp == 4 ? 2 : chirp == 3 ? 3 : 0;
      plan = sized_chirp(samples, profile);
      plan.period = 1;
      run_chirp(frame, chirp, plan, chirp != 2 && chirp != 4, chirp == 0);
      wait_chirp_closed();
      if (chirp == 2) begin
        settle(200);
        check_entries("overrun entry freed at its fit", 2);
      end
    end
    settle(100);
    check_entries("pool full", 3);
    if (overrun_cycles.size() != 1) begin
      fail($sformatf("%0d overrun pulses, expected 1", overrun_cycles.size()));
    end else begin
      longint key;
      key = chirp_key(frame, 2);
      // Chirp timing takes the pulse only while the chirp is open
      if (overrun_cycles[0] < open_cycle[key] || overrun_cycles[0] >= close_cycle[key]) begin
        fail($sformatf(
             "overrun pulse at cycle %0d, chirp open %0d to %0d",
             overrun_cycles[0],
             open_cycle[key],
             close_cycle[key]
             ));
      end
    end
    be_hold = 1'b0;
    drain();
    closes.delete();
    expected = {record(ERR_DROPPED, frame, 2, 0, 1), record(ERR_DROPPED, frame, 4, 0, 0)};
    check_records("overrun", expected);
    regs_desc_count <= 16'd4;
    pulse(1'b1, 1'b0, 0);
    settle(4);
    check_frame_end("overrun frame", frame, 5, 2);
    frame++;
    expected_reads += 3;
  endtask

  // ==========================================================================
  // Drop code after ENABLE, stray record fields
  // ==========================================================================

  task automatic enable_drop_scenario();
    hrs_err_rec_t expected[$];

    // ENABLE ends a frame of COUNT 2 after chirp 0. Chirps 1 and 2 open
    // after ENABLE is set again, before any frame pulse, and both are
    // dropped with NO_DESC because the frame's descriptor is closed.
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd2;
    run_chirp(frame, 0, plain_chirp(), 1'b1, 1'b1);
    wait_chirp_closed();
    regs_enable <= 1'b0;
    settle(4);
    check_frame_end("frame ended by ENABLE", frame, 1, 0);
    regs_enable <= 1'b1;
    settle(2);
    for (int chirp = 1; chirp <= 2; chirp++) begin
      run_chirp(frame, chirp, plain_chirp(), 1'b0, 1'b0);
      wait_chirp_closed();
    end
    settle(20);
    check_no_flags("after ENABLE", 1);
    check_dropped_close("chirp 1 after ENABLE", no_flags());
    check_dropped_close("chirp 2 after ENABLE", no_flags());
    expected = {record(ERR_NO_DESC, frame, 1, 0, 0), record(ERR_NO_DESC, frame, 2, 0, 0)};
    check_records("chirps after ENABLE ended the frame", expected);
    drain();
    expected_reads += 1;
  endtask

  // ==========================================================================
  // Frame table full at a frame start
  // ==========================================================================

  task automatic check_frame_events(input string name, input int takes, input int full,
                                    input int empty);
    if (take_events != takes || frame_full_events != full || desc_empty_events != empty) begin
      fail($sformatf(
           "%s: %0d takes, %0d table-full and %0d queue-empty pulses, expected %0d %0d %0d",
           name,
           take_events,
           frame_full_events,
           desc_empty_events,
           takes,
           full,
           empty
           ));
    end
    take_events = 0;
    frame_full_events = 0;
    desc_empty_events = 0;
  endtask

  // Frame 0 takes a descriptor. Frame 1 starts with descriptors queued
  // but the frame table full, so it takes none and its chirps are NO_DESC
  // with detail 1. Frame 2 starts after the table has room and takes the
  // held descriptor. Frame 3 finds both the queue empty and the table
  // full, which is the empty-queue case.
  task automatic frame_full_scenario();
    hrs_err_rec_t expected[$];

    take_events = 0;
    frame_full_events = 0;
    desc_empty_events = 0;
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd4;
    run_chirp(frame, 0, plain_chirp(), 1'b1, 1'b1);
    wait_chirp_closed();
    settle(20);
    check_frame_events("frame 0", 1, 0, 0);
    check_close("frame 0", no_flags());
    expected = {};
    check_records("frame 0", expected);
    drain();
    expected_reads += 1;

    frames_full <= 1'b1;
    run_chirp(frame + 1, 0, plain_chirp(), 1'b0, 1'b1);
    frame++;
    wait_chirp_closed();
    run_chirp(frame, 1, plain_chirp(), 1'b0, 1'b0);
    wait_chirp_closed();
    settle(20);
    check_frame_events("frame 1 on a full table", 0, 1, 0);
    check_frame_end("frame 0 ended by the pulse of frame 1", frame - 1, 1, 0);
    if (frame_ends.size() != 0) fail("frame end for a frame that took no descriptor");
    check_no_flags("frame 1", 0);
    check_dropped_close("frame 1 chirp 0", no_flags());
    check_dropped_close("frame 1 chirp 1", no_flags());
    expected = {record(ERR_NO_DESC, frame, 0, 0, 1), record(ERR_NO_DESC, frame, 1, 0, 1)};
    check_records("chirps of a frame on a full table", expected);
    drain();

    frames_full <= 1'b0;
    run_chirp(frame + 1, 0, plain_chirp(), 1'b1, 1'b1);
    frame++;
    wait_chirp_closed();
    settle(20);
    check_frame_events("frame 2 after the table has room", 1, 0, 0);
    if (frame_ends.size() != 0) fail("frame end sent for frame 1");
    check_close("frame 2", no_flags());
    expected = {};
    check_records("frame 2", expected);
    drain();
    expected_reads += 1;

    regs_desc_empty <= 1'b1;
    frames_full <= 1'b1;
    run_chirp(frame + 1, 0, plain_chirp(), 1'b0, 1'b1);
    frame++;
    wait_chirp_closed();
    settle(20);
    check_frame_events("frame 3, empty queue and full table", 0, 0, 1);
    check_frame_end("frame 2 ended by the pulse of frame 3", frame - 1, 1, 0);
    check_dropped_close("frame 3 chirp 0", no_flags());
    expected = {record(ERR_NO_DESC, frame, 0, 0, 0)};
    check_records("chirp of a frame with an empty queue and a full table", expected);
    if (frame_number != 32'(frame))
      fail($sformatf("frame number %0d, expected %0d", frame_number, frame));
    frames_full <= 1'b0;
    drain();
  endtask

  task automatic stray_open_scenario();
    hrs_err_rec_t     expected  [$];
    hrs_chirp_flags_t flags;
    chirp_plan_t      plan;
    chirp_plan_t      next_plan;

    // A uniformly long chirp closed by the guard leaves two stray beats per
    // stream, in the close cycle and the one after. The next chirp opens
    // one cycle later, while the four LONG records are still being logged.
    // The stray runs came before that open, so their records name chirp 1.
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd20;
    plan = plain_chirp();
    plan.period = 1;
    next_plan = plain_chirp();
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      plan.beats[stream] = SAMPLES + CLOSE_GUARD + 2;
      next_plan.delay[stream] = 3;
    end
    fork
      run_chirp(frame, 0, plan, 1'b1, 1'b1);
      begin
        settle(SAMPLES + CLOSE_GUARD + 2);
        run_chirp(frame, 1, next_plan, 1'b1, 1'b0);
      end
    join
    wait_chirp_closed();
    settle(40);
    flags = '0;
    flags.long_flag = 4'hF;
    check_close("long before the next open", flags);
    check_close("chirp after the stray beats", no_flags());
    expected = {};
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      expected.push_back(record(ERR_LONG, frame, 0, stream, CLOSE_GUARD));
    end
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      expected.push_back(record(ERR_STRAY, frame, 1, stream, 0));
    end
    check_records("stray runs before an open", expected);
    drain();
    expected_reads += 2;

    pulse(1'b1, 1'b0, 0);
    settle(4);
    check_frame_end("frame of the stray case", frame, 2, 0);
    frame++;
  endtask

  // ==========================================================================
  // Interface points: ENABLE at a pulse, CLIP of dropped chirps, the record
  // queue at its pop, and pool room freed in time
  // ==========================================================================

  int clip_events;

  always @(posedge clk) begin
    if (rst_n) clip_events += int'(count_evt.clip);
  end

  task automatic enable_pulse_cases();
    int opens;

    // A write in the pulse cycle changes ENABLE at the edge that ends that
    // cycle, which here is the edge after the pulse is driven. Cleared
    // there, the pulse is ignored and the frame ends.
    announce("ENABLE cleared in the pulse cycle");
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd20;
    run_chirp(frame, 0, plain_chirp(), 1'b1, 1'b1);
    wait_chirp_closed();
    settle(10);
    opens = est_opens.size();
    seq_chirp_pulse <= 1'b1;
    @(posedge clk);
    seq_chirp_pulse <= 1'b0;
    regs_enable <= 1'b0;
    settle(10);
    if (est_opens.size() != opens) fail("chirp opened by a pulse whose cycle cleared ENABLE");
    check_frame_end("frame ended by ENABLE in a pulse cycle", frame, 1, 0);
    frame++;

    // Set in the pulse cycle, the frame and chirp pulses are taken
    announce("ENABLE set in the pulse cycle");
    fork
      run_chirp(frame, 0, plain_chirp(), 1'b1, 1'b1);
      begin
        @(posedge clk);
        regs_enable <= 1'b1;
      end
    join
    wait_chirp_closed();
    if (est_opens.size() != opens + 1) fail("pulses in the cycle that set ENABLE not taken");

    // Cleared one cycle later, the chirp opens and stays open until its
    // guard, and the frame end waits for its close
    announce("ENABLE cleared after the pulse cycle");
    fork
      run_chirp(frame, 1, plain_chirp(), 1'b1, 1'b0);
      begin
        @(posedge clk);
        @(posedge clk);
        regs_enable <= 1'b0;
      end
    join
    wait_chirp_closed();
    settle(10);
    if (est_opens.size() != opens + 2) fail("chirp not opened by a pulse before ENABLE fell");
    check_frame_end("frame ended by ENABLE after its pulse", frame, 2, 0);
    check_no_flags("ENABLE at the pulse", 3);
    drain();
    expected_reads += 3;
    frame++;
    regs_enable <= 1'b1;
    settle(4);
  endtask

  task automatic dropped_clip_cases();
    hrs_err_rec_t expected[$];
    chirp_plan_t  plan;
    int           detail;

    // Samples below S of a dropped chirp count as clipped like stored ones
    announce("CLIP of dropped chirps");
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd1;
    records.delete();
    clip_events = 0;
    plan = plain_chirp();
    plan.clip_stream = 1;
    plan.clip_lane = 2;
    plan.clip_index = 5;
    plan.ref_clip = 1'b1;
    detail = (1 << 16) | (1 << (1 * REF_LANE + 2));
    run_chirp(frame, 0, plan, 1'b1, 1'b1);
    wait_chirp_closed();
    run_chirp(frame, 1, plan, 1'b0, 1'b0);
    wait_chirp_closed();
    regs_desc_empty <= 1'b1;
    run_chirp(frame + 1, 0, plan, 1'b0, 1'b1);
    wait_chirp_closed();
    settle(40);
    expected = {
      record(ERR_CLIP, frame, 0, 0, detail),
      record(ERR_CLIP, frame, 1, 0, detail),
      record(ERR_OVER_COUNT, frame, 1, 0, 1),
      record(ERR_CLIP, frame + 1, 0, 0, detail),
      record(ERR_NO_DESC, frame + 1, 0, 0, 0)
    };
    check_records("CLIP of dropped chirps", expected);
    if (clip_events != 3) fail($sformatf("%0d clipped samples counted, expected 3", clip_events));
    check_frame_end("frame of COUNT 1", frame, 1, 0);
    closes.delete();
    dropped_closes.delete();
    drain();
    expected_reads += 1;
    frame += 2;
  endtask

  task automatic record_queue_cases();
    hrs_err_rec_t expected[$];
    int           chirps;
    int           lost_before;
    bit           met;

    // Chirps without beats in a frame without a descriptor leave four SHORT
    // records and one NO_DESC each. With the log port held, chirps close
    // until four wait in the record queue.
    announce("record queue full");
    regs_desc_empty <= 1'b1;
    regs_cfg.late_window <= 16'd1000;
    records.delete();
    err_ready <= 1'b0;
    pulse(1'b1, 1'b1, 0);
    chirps = 1;
    do begin
      settle(2);
      pulse(1'b0, 1'b1, 0);
      chirps++;
      settle(2);
      @(negedge clk);
    end while (!u_timing.u_records.snap_full && chirps < 20);
    if (!u_timing.u_records.snap_full) fail("record queue never full");

    // A chirp that closes while four wait and none leaves loses its five
    // records, and they are counted
    lost_before = lost_total;
    settle(2);
    pulse(1'b0, 1'b1, 0);
    chirps++;
    settle(4);
    if (lost_total != lost_before + 5) begin
      fail($sformatf("%0d records counted lost, expected 5", lost_total - lost_before));
    end

    // The next close is lined up with the cycle in which the oldest leaves,
    // which follows the cycle that takes its last record
    announce("fifth chirp as the oldest leaves");
    lost_before = lost_total;
    err_ready <= 1'b1;
    do @(negedge clk);
    while (!(u_timing.u_records.snap_full && u_timing.u_records.record_push
             && $onehot(u_timing.u_records.snap_left)));
    seq_chirp_pulse = 1'b1;
    @(negedge clk);
    seq_chirp_pulse = 1'b0;
    met = u_timing.u_records.close_valid && u_timing.u_records.snap_full
        && u_timing.u_records.snap_pop && u_timing.u_records.snap_push;
    if (!met) fail("close not lined up with the pop of a full record queue");
    chirps++;
    while (u_timing.u_records.snap_full) @(posedge clk);
    pulse(1'b1, 1'b0, 0);
    settle(100);
    if (lost_total != lost_before) fail("records lost when the oldest chirp left");
    expected = {};
    for (int chirp = 0; chirp < chirps; chirp++) begin
      if (chirp == chirps - 3) continue;
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        expected.push_back(record(ERR_SHORT, frame, chirp, stream, 0));
      end
      expected.push_back(record(ERR_NO_DESC, frame, chirp, 0, 0));
    end
    check_records("record queue at its pop", expected);
    dropped_closes.delete();
    regs_cfg.late_window <= 16'(LATE_WINDOW);
    frame += 2;
    settle(4);
  endtask

  task automatic pool_free_cases();
    hrs_err_rec_t expected[$];
    chirp_plan_t  plan;

    // Two chirps of 1,024 words fill the pool while the back end is held.
    // The third opens once the first has been read and fits without a drop.
    announce("pool freed before the next chirp");
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd100;
    set_profile(0, 2047, 11);
    overrun_cycles.delete();
    records.delete();
    be_hold = 1'b1;
    plan = sized_chirp(2047, 0);
    plan.period = 1;
    run_chirp(frame, 0, plan, 1'b1, 1'b1);
    wait_chirp_closed();
    run_chirp(frame, 1, plan, 1'b1, 1'b0);
    wait_chirp_closed();
    settle(100);
    check_entries("pool full", 2);
    be_hold = 1'b0;
    while (entries_used > 1) @(posedge clk);
    run_chirp(frame, 2, plan, 1'b1, 1'b0);
    wait_chirp_closed();
    drain();
    if (overrun_cycles.size() != 0) fail("chirp dropped with the pool freed in time");
    expected = {};
    check_records("pool freed in time", expected);
    check_no_flags("pool freed in time", 3);
    expected_reads += 3;
    set_profile(0, SAMPLES, LOG2N);
    pulse(1'b1, 1'b0, 0);
    settle(4);
    check_frame_end("frame of the pool case", frame, 3, 0);
    frame++;
  endtask

  task automatic control_points_scenario();
    enable_pulse_cases();
    dropped_clip_cases();
    record_queue_cases();
    pool_free_cases();
  endtask

  // ==========================================================================
  // Table banks around the chirp pulse
  // ==========================================================================

  // A table write is refused in a cycle in which its bank is in use, and
  // the register file takes the busy banks of the chirp buffer and the
  // claims of chirp timing. Around a chirp pulse in cycle P the banks of the
  // chirp's profile must be free up to P and in use from P + 1, and the other
  // banks free. A frame pulse in cycle P makes every bank in use at P + 1.
  localparam int CLAIM_SPAN = 10;

  task automatic claim_case(input string name, input int chirp, input int profile,
                            input bit frame_pulse);
    chirp_plan_t       plan;
    logic        [1:0] window_use      [$];
    logic        [1:0] basis_use       [$];
    logic        [1:0] window_named;
    logic        [1:0] basis_named;
    logic        [1:0] window_expected;
    logic        [1:0] basis_expected;

    plan = plain_chirp();
    plan.profile = profile;
    window_named = 2'b01 << regs_profiles[profile].window_bank;
    basis_named = 2'b01 << regs_profiles[profile].basis_bank;
    @(negedge clk);
    window_use.push_back(window_busy | window_claim);
    basis_use.push_back(basis_busy | basis_claim);
    @(posedge clk);
    fork
      run_chirp(frame, chirp, plan, 1'b1, frame_pulse);
      begin
        for (int offset = 0; offset <= CLAIM_SPAN; offset++) begin
          @(negedge clk);
          window_use.push_back(window_busy | window_claim);
          basis_use.push_back(basis_busy | basis_claim);
        end
      end
    join
    for (int offset = -1; offset <= CLAIM_SPAN; offset++) begin
      window_expected = offset <= 0 ? 2'b00 : window_named;
      basis_expected  = offset <= 0 ? 2'b00 : basis_named;
      if (offset == 1 && frame_pulse) begin
        window_expected = 2'b11;
        basis_expected  = 2'b11;
      end
      if (window_use[offset+1] !== window_expected) begin
        fail($sformatf(
             "%s: window banks in use %b %0d cycles from the pulse, expected %b",
             name,
             window_use[offset+1],
             offset,
             window_expected
             ));
      end
      if (basis_use[offset+1] !== basis_expected) begin
        fail($sformatf(
             "%s: basis banks in use %b %0d cycles from the pulse, expected %b",
             name,
             basis_use[offset+1],
             offset,
             basis_expected
             ));
      end
    end
    wait_chirp_closed();
    drain();
    if ((window_busy | window_claim) != '0 || (basis_busy | basis_claim) != '0) begin
      fail($sformatf("%s: banks still in use after the chirp was read", name));
    end
  endtask

  task automatic table_claim_scenario();
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd20;
    regs_profiles[2].window_bank = 1'b0;
    regs_profiles[2].basis_bank  = 1'b1;
    regs_profiles[3].window_bank = 1'b1;
    regs_profiles[3].basis_bank  = 1'b0;
    claim_case("pulse with a frame pulse", 0, 2, 1'b1);
    claim_case("pulse alone", 1, 3, 1'b0);
    claim_case("pulse alone, other banks", 2, 2, 1'b0);
    expected_reads += 3;

    pulse(1'b1, 1'b0, 0);
    settle(4);
    check_frame_end("frame of the table case", frame, 3, 0);
    frame++;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    hrs_err_rec_t expected [$];
    string        scenario;
    int           seed;

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "all";
    end
    errors = 0;
    cycle = 0;
    chirps_read = 0;
    samples_checked = 0;
    expected_reads = 0;
    lost_total = 0;
    dropped_events = 0;
    irq_dropped_events = 0;
    clear_store_count();
    forced_overrun = 1'b0;
    fit_delay = FIT_DELAY;
    fit_number = 0;
    be_hold = 1'b0;
    gap_exact = 1'b0;
    frame = 0;
    // Reset falls after time zero so the asynchronous reset sees an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    drive_valid = '0;
    drive_last = '0;
    drive_data = '0;
    seq_frame_pulse = 1'b0;
    seq_chirp_pulse = 1'b0;
    seq_profile = '0;
    regs_enable = 1'b0;
    regs_desc_empty = 1'b1;
    frames_full = 1'b0;
    regs_desc_count = '0;
    regs_cfg = '0;
    regs_cfg.late_window = 16'(LATE_WINDOW);
    regs_cfg.skew_window = 16'(SKEW_WINDOW);
    regs_cfg.close_timeout = 24'd3000;
    regs_cfg.close_guard = 8'(CLOSE_GUARD);
    regs_cfg.clip_level = 15'(CLIP_LEVEL);
    for (int profile = 0; profile < N_PROFILES; profile++) begin
      regs_profiles[profile] = '0;
      regs_profiles[profile].samples = SAMPLE_W'(SAMPLES);
      regs_profiles[profile].log2n = LOG2N_W'(LOG2N);
      regs_profiles[profile].order = 3'd3;
      regs_profiles[profile].window_bank = profile[0];
      regs_seeds[profile] = '0;
    end
    for (int set = 0; set < 2; set++) begin
      for (int lane = 0; lane < COND_LANES; lane++) begin
        regs_cond_cfg[set][lane] = identity_cfg();
      end
    end
    err_ready = 1'b1;
    settle(2);
    apply_reset();
    regs_enable <= 1'b1;
    settle(2);

    if (scenario == "overrun") begin
      overrun_scenario();
    end else if (scenario == "enable_drop") begin
      enable_drop_scenario();
    end else if (scenario == "frame_full") begin
      frame_full_scenario();
    end else if (scenario == "stray_open") begin
      stray_open_scenario();
    end else if (scenario == "table_claim") begin
      table_claim_scenario();
    end else if (scenario == "control_points") begin
      control_points_scenario();
    end else begin
      flag_scenarios();
      if (dropped_closes.size() != 0) begin
        fail($sformatf("%0d estimator closes of dropped chirps unchecked", dropped_closes.size()));
      end
      pool_scenarios();
      if (est_opens.size() != est_closes.size()) begin
        fail($sformatf("%0d estimator opens and %0d closes", est_opens.size(), est_closes.size()));
      end
      est_opens.delete();
      est_closes.delete();
      dropped_closes.delete();

      announce("forced overruns");
      forced_overrun_scenarios(frame);
      announce("record storm");
      scenario_storm(frame);

      announce("reset");
      // Reset in the middle of a chirp
      fork
        run_chirp(frame, 1, plain_chirp(), 1'b0, 1'b0);
        begin
          settle(9);
          rst_n <= 1'b0;
          settle(4);
          rst_n <= 1'b1;
        end
      join
      drive_valid <= '0;
      settle(40);
      records.delete();
      closes.delete();
      frame_ends.delete();
      est_opens.delete();
      est_closes.delete();
      dropped_closes.delete();
      frame = 0;
      regs_desc_empty <= 1'b0;
      regs_desc_count <= 16'd2;
      run_chirp(frame, 0, plain_chirp(), 1'b1, 1'b1);
      settle(40);
      check_close("after reset", no_flags());
      expected = {};
      check_records("after reset", expected);
      drain();
      expected_reads += 1;
      if (est_opens.size() != 1 || est_closes.size() != 1) begin
        fail($sformatf(
             "after reset: %0d estimator opens and %0d closes, expected one each",
             est_opens.size(),
             est_closes.size()
             ));
      end
    end

    if (chirps_read != expected_reads) begin
      fail($sformatf("%0d chirps read, expected %0d", chirps_read, expected_reads));
    end
    if (read_order.size() != 0) begin
      fail($sformatf("%0d closed chirps never read", read_order.size()));
    end
    $display("%0d chirps read, %0d samples compared, %0d errors", chirps_read, samples_checked,
             errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED, %0d errors", errors);
    end
    $finish;
  end

endmodule
