// ----------------------------------------------------------------------------
// hrs_mit_detect.sv : interference burst detector of one lane
// ----------------------------------------------------------------------------

module hrs_mit_detect
  import hrs_pkg::*;
#(
    parameter int ENTRIES = 8
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   be_en,
    input  logic                                   det_in_valid,
    input  logic                                   det_in_first,
    input  logic             [        INDEX_W-1:0] det_in_index,
    input  logic             [       SAMPLE_W-1:0] det_in_samples,
    input  logic             [$clog2(ENTRIES)-1:0] det_in_entry,
    input  hrs_mit_cfg_t                           det_in_cfg,
    input  hrs_cbuf_word_t                         det_in_word,
    output hrs_cbuf_word_t                         det_out_word,
    output logic                                   det_out_open,
    output logic                                   det_out_open_parity,
    output logic             [        INDEX_W-1:0] det_out_open_start,
    output logic                                   det_out_close,
    output logic                                   det_out_close_parity,
    output logic             [        INDEX_W-1:0] det_out_close_start,
    output logic             [        INDEX_W-1:0] det_out_close_end,
    output logic                                   det_out_close_interp,
    output logic             [                1:0] det_out_close_anchor,
    output hrs_cond_sample_t                       det_out_close_left,
    output hrs_cond_sample_t                       det_out_close_right
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int W_DIFF = W_COND + 1;
  localparam int W_ABS = W_COND;
  localparam int W_MAG = W_COND + 2;
  localparam int W_LEVEL = 25;
  localparam int LEVEL_SHIFT = 5;
  localparam int W_PROD = W_LEVEL + 8;
  localparam int LEVEL_LOW = 13;
  localparam int LEVEL_HIGH = W_LEVEL - LEVEL_LOW;
  localparam int W_PART = LEVEL_LOW + 4;
  localparam int THRESHOLD_SHIFT = 9;
  localparam int HANG = 16;
  localparam int SPAN_MAX = 128;
  localparam int SUSPEND = 2;
  localparam int INTERP_MAX = 96;
  localparam int W_SPAN = 8;
  localparam int W_QUIET = 5;
  localparam int WINDOW = 8;
  localparam int WINDOW_SHIFT = 7;
  localparam int W_WINDOW = W_MAG + $clog2(WINDOW);
  localparam int ANCHOR_MAX = 8;
  localparam int W_ANCHOR = W_COND + $clog2(ANCHOR_MAX);
  localparam int TAP_W = $clog2(ANCHOR_MAX + 1);

  // Stage 4 reads samples n to n-7 for the anchor means
  localparam int HISTORY = 4 + ANCHOR_MAX - 1;

  typedef struct packed {
    logic               first;
    logic               active;         // enabled block, received sample
    logic               last_received;
    logic               nonzero;        // index above zero
    logic [INDEX_W-1:0] index;
    logic [ENTRY_W-1:0] entry;
    logic               interp;
    logic [1:0]         anchor;
    logic [7:0]         threshold;
    logic [15:0]        seed;
  } det_ctrl_t;

  // ==========================================================================
  // Control pipeline, stages 1 to 5
  // ==========================================================================

  det_ctrl_t ctrl_in;
  det_ctrl_t ctrl_s  [1:5];

  assign ctrl_in.first = det_in_valid && det_in_first;
  assign ctrl_in.active = det_in_valid && det_in_cfg.enable
      && (SAMPLE_W'(det_in_index) < det_in_samples);
  assign ctrl_in.last_received = SAMPLE_W'(det_in_index) == det_in_samples - 1'b1;
  assign ctrl_in.nonzero = det_in_index != '0;
  assign ctrl_in.index = det_in_index;
  assign ctrl_in.entry = det_in_entry;
  assign ctrl_in.interp = det_in_cfg.mode == MIT_INTERP;
  assign ctrl_in.anchor = det_in_cfg.anchor;
  assign ctrl_in.threshold = det_in_cfg.threshold;
  assign ctrl_in.seed = det_in_cfg.level_seed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= 5; k++) begin
        ctrl_s[k] <= '0;
      end
    end else if (be_en) begin
      ctrl_s[1] <= ctrl_in;
      for (int k = 2; k <= 5; k++) begin
        ctrl_s[k] <= ctrl_s[k-1];
      end
    end
  end

  // ==========================================================================
  // Sample difference
  // ==========================================================================

  hrs_cbuf_word_t              word_s       [1:HISTORY];
  logic signed    [W_DIFF-1:0] diff_i_s2;
  logic signed    [W_DIFF-1:0] diff_q_s2;
  logic                        pair_clip_s2;
  logic           [ W_ABS-1:0] abs_i_s3;
  logic           [ W_ABS-1:0] abs_q_s3;
  logic                        pair_clip_s3;
  logic           [ W_MAG-1:0] magnitude_s4;
  logic                        pair_clip_s4;
  logic           [ W_MAG-1:0] magnitude_s5;
  logic                        pair_clip_s5;

  // Stage 2 pairs each sample with the one before it, which is the previous
  // sample of the block because valid is contiguous inside a block.
  always_ff @(posedge clk) begin
    if (be_en) begin
      word_s[1] <= det_in_word;
      for (int k = 2; k <= HISTORY; k++) begin
        word_s[k] <= word_s[k-1];
      end
      diff_i_s2 <= W_DIFF'(word_s[1].i) - W_DIFF'(word_s[2].i);
      diff_q_s2 <= W_DIFF'(word_s[1].q) - W_DIFF'(word_s[2].q);
      pair_clip_s2 <= word_s[1].clip || word_s[2].clip;
      abs_i_s3 <= W_ABS'(diff_i_s2 < 0 ? -diff_i_s2 : diff_i_s2);
      abs_q_s3 <= W_ABS'(diff_q_s2 < 0 ? -diff_q_s2 : diff_q_s2);
      pair_clip_s3 <= pair_clip_s2;
      magnitude_s4 <= W_MAG'(abs_i_s3) + W_MAG'(abs_q_s3);
      pair_clip_s4 <= pair_clip_s3;
      magnitude_s5 <= magnitude_s4;
      pair_clip_s5 <= pair_clip_s4;
    end
  end

  // ==========================================================================
  // Window sum and anchor means, registered into stage 5
  // ==========================================================================

  logic             [   W_MAG-1:0] magnitude_d[  1:WINDOW-2];
  logic             [   W_MAG-1:0] older_term [  1:WINDOW-1];
  logic             [W_WINDOW-1:0] older_sum;
  logic             [W_WINDOW-1:0] older_s4;
  logic             [W_WINDOW-1:0] window_sum;
  logic signed      [W_ANCHOR-1:0] pair_sum   [           2] [4];
  logic signed      [W_ANCHOR-1:0] quad_sum   [           2] [2];
  logic signed      [W_ANCHOR-1:0] octet_sum  [           2];
  logic signed      [  W_COND-1:0] anchor_mean[           2];
  hrs_cond_sample_t                anchor_s   [0:ANCHOR_MAX];

  // Differences from before the block, and that of sample 0, count as zero.
  // The seven older terms are summed while the sample is in stage 3, from
  // the magnitudes they hold one stage later, so stage 4 adds only its own.
  always_comb begin
    older_term[1] = ctrl_s[3].index > INDEX_W'(1) ? magnitude_s4 : '0;
    for (int j = 2; j < WINDOW; j++) begin
      older_term[j] = ctrl_s[3].index > INDEX_W'(j) ? magnitude_d[j-1] : '0;
    end
    older_sum = '0;
    for (int j = 1; j < WINDOW; j++) begin
      older_sum = older_sum + W_WINDOW'(older_term[j]);
    end
  end

  assign window_sum = (ctrl_s[4].nonzero ? W_WINDOW'(magnitude_s4) : '0) + older_s4;

  // Means of the newest 8, 4, 2 and 1 samples, chosen by the anchor length
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      pair_sum[0][k] = W_ANCHOR'(word_s[4+2*k].i) + W_ANCHOR'(word_s[5+2*k].i);
      pair_sum[1][k] = W_ANCHOR'(word_s[4+2*k].q) + W_ANCHOR'(word_s[5+2*k].q);
    end
    for (int part = 0; part < 2; part++) begin
      quad_sum[part][0] = pair_sum[part][0] + pair_sum[part][1];
      quad_sum[part][1] = pair_sum[part][2] + pair_sum[part][3];
      octet_sum[part]   = quad_sum[part][0] + quad_sum[part][1];
      case (ctrl_s[4].anchor)
        2'd0: anchor_mean[part] = W_COND'((octet_sum[part] + W_ANCHOR'(4)) >>> 3);
        2'd1: anchor_mean[part] = W_COND'((quad_sum[part][0] + W_ANCHOR'(2)) >>> 2);
        2'd2: anchor_mean[part] = W_COND'((pair_sum[part][0] + W_ANCHOR'(1)) >>> 1);
        default: anchor_mean[part] = part == 0 ? word_s[4].i : word_s[4].q;
      endcase
    end
  end

  // anchor_s[k] holds the mean of the K samples up to n-k of the stage 5 sample
  always_ff @(posedge clk) begin
    if (be_en) begin
      magnitude_d[1] <= magnitude_s4;
      for (int j = 2; j < WINDOW - 1; j++) begin
        magnitude_d[j] <= magnitude_d[j-1];
      end
      older_s4    <= older_sum;
      anchor_s[0] <= '{q: anchor_mean[1], i: anchor_mean[0]};
      for (int k = 1; k <= ANCHOR_MAX; k++) begin
        anchor_s[k] <= anchor_s[k-1];
      end
    end
  end

  // ==========================================================================
  // Channel table
  // ==========================================================================

  logic [   ENTRIES-1:0] table_valid;
  logic [   W_LEVEL-1:0] table_level        [ENTRIES];
  logic [   W_LEVEL-1:0] table_activity     [ENTRIES];
  logic [   ENTRIES-1:0] table_carry;
  logic [    W_SPAN-1:0] table_carry_span   [ENTRIES];
  logic                  table_write;
  logic                  write_carry;
  logic [    W_SPAN-1:0] write_carry_span;

  // ==========================================================================
  // Threshold product and tests, two stages
  // ==========================================================================

  logic [   W_LEVEL-1:0] level_q;
  logic [   W_LEVEL-1:0] init_level_s4;
  logic [   W_LEVEL-1:0] init_level_s5;
  logic [   W_LEVEL-1:0] init_activity_s5;
  logic                  init_carry_s5;
  logic [    W_SPAN-1:0] init_carry_span_s5;
  logic [   W_LEVEL-1:0] product_level;
  logic [   W_LEVEL+3:0] product_low;
  logic [   W_LEVEL+3:0] product_high;
  logic [    W_PROD-1:0] product;
  logic                  diff_over_s5;
  logic                  window_over_s5;
  logic [ LEVEL_LOW-1:0] level_low;
  logic [LEVEL_HIGH-1:0] level_high;
  logic [    W_PART-1:0] part_low           [      2];
  logic [    W_PART-1:0] part_high          [      2];

  (* keep *)logic [           3:0] threshold_low_s3   [      2];
  (* keep *)logic [           3:0] threshold_high_s3  [      2];

  // The starting level is read while sample 0 is in stage 3. The table entry
  // of a block is last written by a block at least two blocks earlier,
  // because consecutive blocks belong to different groups.
  // The activity and the carry are read the same way one stage later.
  always_ff @(posedge clk) begin
    if (be_en) begin
      init_level_s4 <= table_valid[ctrl_s[3].entry] ? table_level[ctrl_s[3].entry]
          : W_LEVEL'({ctrl_s[3].seed, LEVEL_SHIFT'(0)});
      init_level_s5 <= init_level_s4;
      init_activity_s5 <= table_valid[ctrl_s[4].entry] ? table_activity[ctrl_s[4].entry]
          : W_LEVEL'({ctrl_s[4].seed, LEVEL_SHIFT'(0)});
      init_carry_s5 <= table_valid[ctrl_s[4].entry] && table_carry[ctrl_s[4].entry];
      init_carry_span_s5 <= table_carry_span[ctrl_s[4].entry];
    end
  end

  // The first three samples of a block compare against the level the block
  // starts from, so the product input switches to it while sample 0 is in
  // stages 4 and 5.
  assign product_level = ctrl_s[4].first ? init_level_s4
      : ctrl_s[5].first ? init_level_s5 : level_q;

  // The level is split into halves, and each threshold nibble has one kept
  // copy for each half. Synthesis joins the control records of the lanes,
  // which otherwise leaves one register driving the products of every lane.
  always_ff @(posedge clk) begin
    if (be_en) begin
      for (int half = 0; half < 2; half++) begin
        threshold_low_s3[half]  <= ctrl_s[2].threshold[3:0];
        threshold_high_s3[half] <= ctrl_s[2].threshold[7:4];
      end
    end
  end

  assign level_low = product_level[LEVEL_LOW-1:0];
  assign level_high = product_level[W_LEVEL-1:LEVEL_LOW];

  assign product_low = (W_LEVEL + 4)'(part_low[0]) + ((W_LEVEL + 4)'(part_low[1]) << LEVEL_LOW);
  assign product_high = (W_LEVEL + 4)'(part_high[0]) + ((W_LEVEL + 4)'(part_high[1]) << LEVEL_LOW);
  assign product = W_PROD'(product_low) + (W_PROD'(product_high) << 4);

  // Both tests compare in stage 4 against the joined product and are
  // registered, to keep the compares out of the burst state's cycle.
  always_ff @(posedge clk) begin
    if (be_en) begin
      part_low[0]    <= W_PART'(level_low) * W_PART'(threshold_low_s3[0]);
      part_low[1]    <= W_PART'(level_high) * W_PART'(threshold_low_s3[1]);
      part_high[0]   <= W_PART'(level_low) * W_PART'(threshold_high_s3[0]);
      part_high[1]   <= W_PART'(level_high) * W_PART'(threshold_high_s3[1]);
      diff_over_s5   <= (W_PROD'(magnitude_s4) << THRESHOLD_SHIFT) > product;
      window_over_s5 <= (W_PROD'(window_sum) << WINDOW_SHIFT) > product;
    end
  end

  // ==========================================================================
  // Burst state
  // ==========================================================================

  logic                           open_q;
  logic             [INDEX_W-1:0] start_q;
  logic             [INDEX_W-1:0] last_q;
  logic             [ W_SPAN-1:0] span_q;
  logic             [W_QUIET-1:0] quiet_q;
  logic             [        1:0] suspend_q;
  logic             [W_LEVEL-1:0] activity_q;
  logic             [INDEX_W-1:0] floor_q;
  logic                           anchored_q;
  logic                           parity_q;
  hrs_cond_sample_t               left_q;
  hrs_cond_sample_t               right_q;

  logic                           open_e;
  logic             [ W_SPAN-1:0] span_e;
  logic             [W_QUIET-1:0] quiet_e;
  logic             [        1:0] suspend_e;
  logic             [W_LEVEL-1:0] level_e;
  logic             [W_LEVEL-1:0] activity_e;
  logic             [INDEX_W-1:0] floor_e;
  logic                           carry_e;
  logic             [ W_SPAN-1:0] carry_span_e;

  logic                           open_n;
  logic             [INDEX_W-1:0] start_n;
  logic             [INDEX_W-1:0] last_n;
  logic             [ W_SPAN-1:0] span_n;
  logic             [W_QUIET-1:0] quiet_n;
  logic             [        1:0] suspend_n;
  logic             [W_LEVEL-1:0] level_n;
  logic             [W_LEVEL-1:0] activity_n;
  logic             [INDEX_W-1:0] floor_n;
  logic                           anchored_n;
  hrs_cond_sample_t               left_n;
  hrs_cond_sample_t               right_n;

  logic                           testable;
  logic                           diff_hit;
  logic                           window_hit;
  logic                           sample_hit;
  logic                           hit;
  logic             [INDEX_W-1:0] window_place;
  logic             [W_QUIET-1:0] window_quiet;
  logic                           window_later;
  logic                           window_clear;
  logic                           window_anchored;
  logic             [W_QUIET-1:0] window_floor_quiet;
  logic                           sample_anchored;
  logic             [  INDEX_W:0] anchor_floor;
  logic             [W_QUIET-1:0] anchor_length;
  logic             [  TAP_W-1:0] right_tap;
  logic                           frozen;
  logic                           forced;
  logic                           hang_close;
  logic                           edge_close;
  logic                           close;
  logic             [INDEX_W-1:0] close_end;
  logic             [  INDEX_W:0] close_length;
  logic             [W_LEVEL-1:0] level_step;
  logic             [W_LEVEL-1:0] activity_step;
  // verilator lint_off UNUSEDSIGNAL
  // Stage 5 does not read the threshold and seed of the control record
  det_ctrl_t                      ctrl;
  // verilator lint_on UNUSEDSIGNAL

  assign ctrl = ctrl_s[5];

  // Start of a block
  assign open_e = ctrl.first ? 1'b0 : open_q;
  assign span_e = span_q;
  assign quiet_e = quiet_q;
  assign suspend_e = ctrl.first ? 2'd0 : suspend_q;
  assign level_e = ctrl.first ? init_level_s5 : level_q;
  assign activity_e = ctrl.first ? init_activity_s5 : activity_q;
  assign floor_e = ctrl.first ? '0 : floor_q;
  assign carry_e = init_carry_s5;
  assign carry_span_e = init_carry_span_s5;

  // Running means
  assign level_step = level_e - (level_e >> LEVEL_SHIFT) + W_LEVEL'(magnitude_s5);
  assign activity_step = activity_e - (activity_e >> LEVEL_SHIFT) + W_LEVEL'(magnitude_s5);

  // Detection
  assign testable = ctrl.nonzero && suspend_e == 2'd0;
  assign diff_hit = testable && diff_over_s5;
  assign window_hit = testable && window_over_s5;
  assign sample_hit = word_s[5].clip || diff_hit;
  assign hit = sample_hit || window_hit;

  // A window hit is placed on the first sample of its window. Both
  // placements are worked out ahead of the tests, which only select.
  assign window_place = ctrl.index >= INDEX_W'(WINDOW) ? ctrl.index - INDEX_W'(WINDOW - 1)
      : INDEX_W'(1);
  assign window_quiet = W_QUIET'(ctrl.index - window_place);
  assign window_later = window_quiet <= quiet_e;
  assign window_clear = window_place >= floor_e;
  assign window_floor_quiet = W_QUIET'(ctrl.index - floor_e);
  assign anchor_length = W_QUIET'(ANCHOR_MAX >> ctrl.anchor);
  assign right_tap = TAP_W'(ANCHOR_MAX) - TAP_W'(anchor_length);
  assign anchor_floor = (INDEX_W + 1)'(floor_e) + (INDEX_W + 1)'(anchor_length);
  assign window_anchored = (INDEX_W + 1)'(window_place) >= anchor_floor;
  assign sample_anchored = (INDEX_W + 1)'(ctrl.index) >= anchor_floor;

  always_comb begin
    open_n = open_e;
    start_n = start_q;
    last_n = last_q;
    span_n = span_e;
    quiet_n = quiet_e;
    anchored_n = anchored_q;
    left_n = left_q;
    right_n = right_q;
    frozen = open_e;
    forced = 1'b0;
    hang_close = 1'b0;
    suspend_n = suspend_e != 2'd0 ? suspend_e - 2'd1 : 2'd0;

    if (ctrl.first && carry_e) begin
      open_n = 1'b1;
      start_n = '0;
      last_n = '0;
      span_n = carry_span_e + 1'b1;
      quiet_n = '0;
      anchored_n = 1'b0;
      left_n = '0;
      frozen = 1'b1;
      forced = span_n >= W_SPAN'(SPAN_MAX);
    end else if (open_e) begin
      span_n  = span_e + 1'b1;
      quiet_n = quiet_e + 1'b1;
      if (sample_hit) begin
        last_n  = ctrl.index;
        quiet_n = '0;
      end else if (window_hit && window_later) begin
        last_n  = window_place;
        quiet_n = window_quiet;
      end
      if (quiet_n == W_QUIET'(ANCHOR_MAX)) begin
        right_n = anchor_s[right_tap];
      end
      if (quiet_n == W_QUIET'(HANG)) begin
        hang_close = 1'b1;
      end else if (span_n == W_SPAN'(SPAN_MAX)) begin
        forced = 1'b1;
      end
    end else if (hit) begin
      open_n = 1'b1;
      span_n = W_SPAN'(1);
      frozen = 1'b1;
      if (sample_hit) begin
        start_n = ctrl.index;
        quiet_n = '0;
        anchored_n = sample_anchored;
        left_n = anchor_s[1];
      end else begin
        start_n = window_clear ? window_place : floor_e;
        quiet_n = window_clear ? window_quiet : window_floor_quiet;
        anchored_n = window_anchored;
        left_n = anchor_s[ANCHOR_MAX];
      end
      last_n = start_n;
    end

    activity_n = (ctrl.nonzero && !pair_clip_s5) ? activity_step : activity_e;
    level_n = (ctrl.nonzero && !frozen) ? level_step : level_e;
    if (forced) begin
      level_n   = activity_n;
      suspend_n = 2'(SUSPEND);
    end
    if (forced || hang_close) begin
      open_n = 1'b0;
    end

    // A burst still open after the last received sample is closed on it and
    // carried into the channel's next block.
    edge_close = ctrl.last_received && open_n;
    close = forced || hang_close || edge_close;
    close_end = hang_close ? last_n : ctrl.index;
    if (edge_close) begin
      open_n = 1'b0;
    end
    floor_n = close ? close_end + 1'b1 : floor_e;
  end

  assign close_length = (INDEX_W + 1)'(close_end) - (INDEX_W + 1)'(start_n) + 1'b1;

  assign table_write = ctrl.active && ctrl.last_received;
  assign write_carry = edge_close;
  assign write_carry_span = edge_close ? span_n : '0;

  // Table update at the last received sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid <= '0;
    end else if (be_en && table_write) begin
      table_valid[ctrl_s[5].entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (be_en && table_write) begin
      table_level[ctrl_s[5].entry]      <= level_n;
      table_activity[ctrl_s[5].entry]   <= activity_n;
      table_carry[ctrl_s[5].entry]      <= write_carry;
      table_carry_span[ctrl_s[5].entry] <= write_carry_span;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      suspend_q <= '0;
      floor_q   <= '0;
      parity_q  <= 1'b0;
    end else if (be_en) begin
      if (ctrl.first) begin
        parity_q <= !parity_q;
      end
      if (ctrl.active) begin
        open_q    <= open_n;
        suspend_q <= suspend_n;
        floor_q   <= floor_n;
      end else if (ctrl.first) begin
        open_q    <= 1'b0;
        suspend_q <= '0;
        floor_q   <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_en && ctrl.active) begin
      start_q    <= start_n;
      last_q     <= last_n;
      span_q     <= span_n;
      quiet_q    <= quiet_n;
      anchored_q <= anchored_n;
      level_q    <= level_n;
      activity_q <= activity_n;
      left_q     <= left_n;
      right_q    <= right_n;
    end
  end

  // ==========================================================================
  // Close event, held until the next enabled cycle
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_out_close <= 1'b0;
    end else if (be_en) begin
      det_out_close <= ctrl.active && close;
    end
  end

  always_ff @(posedge clk) begin
    if (be_en && ctrl.active && close) begin
      det_out_close_parity <= ctrl.first ? !parity_q : parity_q;
      det_out_close_start <= start_n;
      det_out_close_end <= close_end;
      det_out_close_interp <= ctrl.interp && hang_close && anchored_n
          && close_length <= (INDEX_W + 1)'(INTERP_MAX);
      det_out_close_anchor <= ctrl.anchor;
      det_out_close_left <= left_n;
      det_out_close_right <= right_n;
    end
  end

  assign det_out_word = word_s[5];
  assign det_out_open_parity = parity_q;
  assign det_out_open = open_q;
  assign det_out_open_start = start_q;

endmodule
