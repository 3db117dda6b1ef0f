// ----------------------------------------------------------------------------
// tb_fe_frontend.sv : ingest, chirp timing and chirp buffer scenarios
// ----------------------------------------------------------------------------

module tb_fe_frontend;
  import hrs_pkg::*;

  localparam int N_STREAMS = 4;
  localparam int N_CHANNELS = 16;
  localparam int N_LANES = 2;
  localparam int LOG2_NMAX = 11;
  localparam int SAMPLES = 16;
  localparam int LOG2N = 8;
  localparam int PERIOD = 2;
  localparam int LATE_WINDOW = 8;
  localparam int SKEW_WINDOW = 4;
  localparam int CLOSE_GUARD = 6;
  localparam int CLIP_LEVEL = 30000;
  localparam int WATCHDOG = 400000;

  logic                                               clk;
  logic                                               rst_n;

  // ==========================================================================
  // Device ports
  // ==========================================================================

  logic             [ N_STREAMS-1:0]                  s_axis_tvalid;
  logic             [ N_STREAMS-1:0]                  s_axis_tready;
  logic             [ N_STREAMS-1:0][AXIS_DATA_W-1:0] s_axis_tdata;
  logic             [ N_STREAMS-1:0]                  s_axis_tlast;
  logic                                               seq_frame_pulse;
  logic                                               seq_chirp_pulse;
  logic             [           1:0]                  seq_profile;

  logic             [ N_STREAMS-1:0]                  ingest_valid;
  logic             [ N_STREAMS-1:0]                  ingest_last;
  hrs_raw_sample_t  [ N_STREAMS-1:0][ COND_LANES-1:0] ingest_data;
  logic             [ N_STREAMS-1:0][ COND_LANES-1:0] ingest_clip;
  logic             [ N_STREAMS-1:0]                  ingest_wait;

  logic                                               regs_enable;
  hrs_timing_cfg_t                                    regs_cfg;
  hrs_profile_t     [N_PROFILES-1:0]                  regs_profiles;
  hrs_coef_t        [N_PROFILES-1:0]                  regs_seeds;
  logic                                               regs_parity;
  logic                                               regs_desc_empty;
  logic             [          15:0]                  regs_desc_count;
  hrs_cond_cfg_t    [           1:0][ COND_LANES-1:0] regs_cond_cfg;

  hrs_beat_tag_t    [ N_STREAMS-1:0]                  timing_tag;
  logic                                               frame_start;
  logic             [          31:0]                  frame_number;
  logic                                               cbuf_free;
  logic                                               cbuf_free_bank;
  logic                                               open_valid;
  logic                                               open_bank;
  hrs_chirp_rec_t                                     open_rec;
  hrs_coef_t                                          open_coef;
  logic                                               close_valid;
  logic                                               close_bank;
  hrs_chirp_flags_t                                   close_flags;
  logic                                               frame_end;
  hrs_frame_end_t                                     frame_end_info;
  logic                                               err_valid;
  hrs_err_rec_t                                       err_rec;
  logic                                               err_ready;
  hrs_count_evt_t                                     count_evt;
  logic                                               irq_dropped;
  logic                                               irq_desc_empty;
  logic                                               chirp_open;

  logic             [ N_STREAMS-1:0]                  cond_valid;
  hrs_cond_sample_t [ N_STREAMS-1:0][   REF_LANE-1:0] cond_data;
  logic             [ N_STREAMS-1:0][   REF_LANE-1:0] cond_clip;
  hrs_beat_tag_t    [ N_STREAMS-1:0]                  cond_tag;
  logic                                               ref_valid;
  hrs_cond_sample_t                                   ref_data;
  logic                                               ref_clip;

  logic                                               be_en;
  logic                                               be_valid;
  hrs_cond_sample_t [   N_LANES-1:0]                  be_data;
  logic             [   N_LANES-1:0]                  be_clip;
  hrs_block_sb_t                                      be_sb;
  hrs_slot_t        [   N_SLOTS-1:0]                  be_slots;
  logic             [   N_SLOTS-1:0]                  be_slot_valid;
  logic                                               release_valid;
  logic             [    SLOT_W-1:0]                  release_slot;
  logic             [           1:0]                  banks_busy;
  logic             [           1:0]                  window_busy;
  logic             [           1:0]                  basis_busy;
  logic                                               be_busy;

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
      .ingest_timing_valid       (ingest_valid),
      .ingest_timing_last        (ingest_last),
      .ingest_timing_clip        (ingest_clip),
      .ingest_timing_wait        (ingest_wait),
      .timing_cond_tag           (timing_tag),
      .timing_frame_start        (frame_start),
      .timing_frame_number       (frame_number),
      .cbuf_timing_free          (cbuf_free),
      .cbuf_timing_free_bank     (cbuf_free_bank),
      .timing_cbuf_open          (open_valid),
      .timing_cbuf_open_bank     (open_bank),
      .timing_cbuf_open_rec      (open_rec),
      .timing_cbuf_open_coef     (open_coef),
      .timing_cbuf_close         (close_valid),
      .timing_cbuf_close_bank    (close_bank),
      .timing_cbuf_close_flags   (close_flags),
      .cbuf_timing_overrun       (1'b0),
      .timing_est_open           (),
      .timing_est_open_dropped   (),
      .timing_est_open_entry     (),
      .timing_est_open_rec       (),
      .timing_est_open_profile   (),
      .timing_est_open_seed      (),
      .timing_est_close          (),
      .timing_est_close_flags    (),
      .timing_dma_frame_end      (frame_end),
      .timing_dma_frame_end_info (frame_end_info),
      .timing_regs_err_lost      (),
      .timing_regs_err_valid     (err_valid),
      .timing_regs_err           (err_rec),
      .regs_timing_err_ready     (err_ready),
      .timing_regs_count         (count_evt),
      .timing_regs_irq_dropped   (irq_dropped),
      .timing_regs_irq_desc_empty(irq_desc_empty),
      .timing_regs_chirp_open    (chirp_open)
  );

  hrs_chirp_buffer #(
      .N_CHANNELS   (N_CHANNELS),
      .N_STREAMS    (N_STREAMS),
      .N_LANES      (N_LANES),
      .LOG2_NMAX    (LOG2_NMAX),
      .HAS_ESTIMATOR(1'b0)
  ) u_cbuf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cond_cbuf_valid        (cond_valid),
      .cond_cbuf_data         (cond_data),
      .cond_cbuf_clip         (cond_clip),
      .cond_cbuf_tag          (cond_tag),
      .timing_cbuf_open       (open_valid),
      .timing_cbuf_open_bank  (open_bank),
      .timing_cbuf_open_rec   (open_rec),
      .timing_cbuf_open_coef  (open_coef),
      .timing_cbuf_close      (close_valid),
      .timing_cbuf_close_bank (close_bank),
      .timing_cbuf_close_flags(close_flags),
      .cbuf_timing_free       (cbuf_free),
      .cbuf_timing_free_bank  (cbuf_free_bank),
      .est_cbuf_fit_valid     (1'b0),
      .est_cbuf_fit_bank      (1'b0),
      .est_cbuf_fit           ('0),
      .est_cbuf_coef          ('0),
      .be_en                  (be_en),
      .be_cbuf_drained        (1'b1),
      .cbuf_be_valid          (be_valid),
      .cbuf_be_data           (be_data),
      .cbuf_be_clip           (be_clip),
      .cbuf_be_sb             (be_sb),
      .cbuf_be_slots          (be_slots),
      .cbuf_be_slot_valid     (be_slot_valid),
      .dma_cbuf_release       (release_valid),
      .dma_cbuf_release_slot  (release_slot),
      .cbuf_regs_banks_busy   (banks_busy),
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
  // Sample values
  // ==========================================================================

  function automatic hrs_raw_sample_t sample_value(input int frame, input int chirp,
                                                   input int channel, input int index);
    hrs_raw_sample_t value;
    value.i = 16'(((frame * 7 + chirp * 13 + channel * 29 + index * 5) % 20000) - 10000);
    value.q = 16'(((frame * 3 + chirp * 17 + channel * 11 + index * 7) % 20000) - 10000);
    return value;
  endfunction

  // Beats stored per chirp, keyed by frame and chirp number
  int stored_beats[longint][N_STREAMS];
  int clip_beat[longint][N_CHANNELS];

  function automatic longint chirp_key(input int frame, input int chirp);
    return longint'(frame) * 65536 + longint'(chirp);
  endfunction

  // ==========================================================================
  // Stream drivers
  // ==========================================================================

  logic [N_STREAMS-1:0] drive_valid;
  logic [N_STREAMS-1:0] drive_last;
  logic [N_STREAMS-1:0][AXIS_DATA_W-1:0] drive_data;

  assign s_axis_tvalid = drive_valid;
  assign s_axis_tlast  = drive_last;
  assign s_axis_tdata  = drive_data;

  task automatic send_stream(input int stream, input int frame, input int chirp, input int delay,
                             input int beats, input int last_at, input int clip_lane,
                             input int clip_index, input bit ref_clip, input int period);
    repeat (delay) @(posedge clk);
    for (int index = 0; index < beats; index++) begin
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
      drive_valid[stream] <= 1'b1;
      drive_last[stream]  <= index == last_at;
      drive_data[stream]  <= lanes;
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
    int clip_stream;
    int clip_lane;
    int clip_index;
    bit ref_clip;
    int period;
  } chirp_plan_t;

  function automatic chirp_plan_t plain_chirp();
    chirp_plan_t plan;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      plan.delay[stream]   = 0;
      plan.beats[stream]   = SAMPLES;
      plan.last_at[stream] = SAMPLES - 1;
    end
    plan.clip_stream = -1;
    plan.clip_lane = -1;
    plan.clip_index = -1;
    plan.ref_clip = 1'b0;
    plan.period = PERIOD;
    return plan;
  endfunction

  // Pulses go out in the current cycle. Beats start with the pulse.
  task automatic pulse(input bit frame, input bit chirp);
    seq_frame_pulse <= frame;
    seq_chirp_pulse <= chirp;
    seq_profile     <= 2'd1;
    @(posedge clk);
    seq_frame_pulse <= 1'b0;
    seq_chirp_pulse <= 1'b0;
  endtask

  task automatic run_chirp(input int frame, input int chirp, input chirp_plan_t plan,
                           input bit stored, input bit frame_pulse);
    longint key;
    key = chirp_key(frame, chirp);
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      int delivered;
      delivered = plan.beats[stream] < SAMPLES ? plan.beats[stream] : SAMPLES;
      stored_beats[key][stream] = stored ? delivered : 0;
    end
    for (int channel = 0; channel < N_CHANNELS; channel++) begin
      clip_beat[key][channel] = -1;
    end
    if (plan.clip_stream >= 0) begin
      clip_beat[key][plan.clip_stream*REF_LANE+plan.clip_lane] = plan.clip_index;
    end
    // Four streams in this build
    fork
      pulse(frame_pulse, 1'b1);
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

  // ==========================================================================
  // Monitors
  // ==========================================================================

  hrs_err_rec_t     records         [$];
  hrs_chirp_flags_t closes          [$];
  hrs_frame_end_t   frame_ends      [$];
  int               chirps_read;
  int               samples_checked;

  always @(posedge clk) begin
    if (rst_n && err_valid && err_ready) begin
      records.push_back(err_rec);
    end
    if (rst_n && close_valid) begin
      closes.push_back(close_flags);
    end
    if (rst_n && frame_end) begin
      frame_ends.push_back(frame_end_info);
    end
  end

  // Back-end read-back and slot release
  int read_sample;
  int release_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_sample <= 0;
    end else if (be_en && be_valid) begin
      hrs_slot_t slot;
      longint key;
      int sample;
      slot = be_slots[be_sb.slot];
      key = chirp_key(int'(slot.rec.frame), int'(slot.rec.chirp));
      sample = be_sb.first ? 0 : read_sample;
      if (!stored_beats.exists(key)) begin
        fail($sformatf("read of unknown chirp %0d.%0d", slot.rec.frame, slot.rec.chirp));
      end else begin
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
      if (be_sb.last != (sample == (1 << LOG2N) - 1)) begin
        fail($sformatf("block end flag at sample %0d", sample));
      end
      read_sample <= sample + 1;
      if (be_sb.last && be_sb.chirp_last) begin
        chirps_read++;
        release_queue.push_back(int'(be_sb.slot));
      end
    end
  end

  always @(posedge clk) begin
    release_valid <= 1'b0;
    if (rst_n && release_queue.size() > 0 && ($urandom % 4) == 0) begin
      release_valid <= 1'b1;
      release_slot  <= SLOT_W'(release_queue.pop_front());
    end
  end

  always @(posedge clk) begin
    be_en <= ($urandom % 10) != 0;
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

  task automatic settle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while ((banks_busy != '0 || be_busy || release_queue.size() > 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) begin
      fail("chirp buffer did not drain");
    end
    settle(20);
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
  // Scenarios
  // ==========================================================================

  initial begin
    hrs_err_rec_t     expected[$];
    hrs_chirp_flags_t flags;
    chirp_plan_t      plan;
    int               frame;
    int               seed;

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    cycle = 0;
    chirps_read = 0;
    samples_checked = 0;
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

    // Normal chirp, frame and chirp pulse in one cycle
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd20;
    frame = 0;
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

    // No bank: the third of three quick chirps
    run_chirp(frame, 7, plain_chirp(), 1'b1, 1'b0);
    settle(30);
    run_chirp(frame, 8, plain_chirp(), 1'b1, 1'b0);
    settle(30);
    run_chirp(frame, 9, plain_chirp(), 1'b0, 1'b0);
    settle(40);
    check_close("bank 1", no_flags());
    check_close("bank 2", no_flags());
    expected = {record(ERR_DROPPED, frame, 9, 0, 0)};
    check_records("no bank", expected);
    drain();

    // Over count: frame of one chirp
    regs_desc_count <= 16'd1;
    run_chirp(frame + 1, 0, plain_chirp(), 1'b1, 1'b1);
    check_frame_end("previous frame", frame, 10, 1);
    frame++;
    settle(10);
    check_frame_end("count reached", frame, 1, 0);
    settle(30);
    run_chirp(frame, 1, plain_chirp(), 1'b0, 1'b0);
    settle(40);
    check_close("over count", no_flags());
    expected = {record(ERR_OVER_COUNT, frame, 1, 0, 1)};
    check_records("over count", expected);
    drain();

    // No descriptor
    regs_desc_empty <= 1'b1;
    run_chirp(frame + 1, 0, plain_chirp(), 1'b0, 1'b1);
    frame++;
    settle(40);
    expected = {record(ERR_NO_DESC, frame, 0, 0, 0)};
    check_records("no descriptor", expected);
    if (frame_ends.size() != 0) fail("frame end for a frame without descriptor");
    drain();

    // Two frame pulses in a row, then a chirp
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd4;
    pulse(1'b1, 1'b0);
    pulse(1'b1, 1'b0);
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
    frame = 0;
    regs_desc_empty <= 1'b0;
    regs_desc_count <= 16'd2;
    run_chirp(frame, 0, plain_chirp(), 1'b1, 1'b1);
    settle(40);
    check_close("after reset", no_flags());
    expected = {};
    check_records("after reset", expected);
    drain();

    if (chirps_read != 12) begin
      fail($sformatf("%0d chirps read, expected 12", chirps_read));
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
