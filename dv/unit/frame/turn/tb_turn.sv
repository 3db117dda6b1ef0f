// ----------------------------------------------------------------------------
// tb_turn.sv : corner turn against the reference blocks
// ----------------------------------------------------------------------------

module tb_turn
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2,
    parameter int WATCHDOG   = 3_000_000
);

  localparam int N_GROUPS = N_CHANNELS / N_LANES;
  localparam int MAX_JOBS = 16;
  localparam int MAX_ERRORS = 10;
  localparam int SB_FIELDS = 12;
  localparam int RESET_CYCLES = 4;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  hrs_job_run_t                                    job_run               [JOB_COPIES];
  logic           [              1:0]              turn_fetch_half_free;
  logic                                            fetch_turn_beat_valid;
  hrs_tile_beat_t                                  fetch_turn_beat;
  logic           [FP_AXI_DATA_W-1:0]              fetch_turn_beat_data;
  logic                                            fetch_turn_tile_valid;
  logic                                            fetch_turn_tile_half;
  hrs_tile_t                                       fetch_turn_tile;
  logic                                            cell_dop_en;
  logic           [              9:0]              turn_regs_win_addr;
  logic           [     W_DWCOEF-1:0]              regs_turn_win_coef;
  logic                                            turn_fft_valid;
  logic           [      N_LANES-1:0][2*W_DIN-1:0] turn_fft_data;
  hrs_dop_sb_t                                     turn_fft_sb;
  logic                                            turn_job_lookup_copy;
  logic           [      CHIRP_W-1:0]              turn_job_lookup_chirp;
  logic                                            job_turn_lookup_used;

  hrs_corner_turn #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_run              (job_run),
      .turn_fetch_half_free (turn_fetch_half_free),
      .fetch_turn_beat_valid(fetch_turn_beat_valid),
      .fetch_turn_beat      (fetch_turn_beat),
      .fetch_turn_beat_data (fetch_turn_beat_data),
      .fetch_turn_tile_valid(fetch_turn_tile_valid),
      .fetch_turn_tile_half (fetch_turn_tile_half),
      .fetch_turn_tile      (fetch_turn_tile),
      .cell_dop_en          (cell_dop_en),
      .turn_regs_win_addr   (turn_regs_win_addr),
      .regs_turn_win_coef   (regs_turn_win_coef),
      .turn_fft_valid       (turn_fft_valid),
      .turn_fft_data        (turn_fft_data),
      .turn_fft_sb          (turn_fft_sb),
      .turn_job_lookup_copy (turn_job_lookup_copy),
      .turn_job_lookup_chirp(turn_job_lookup_chirp),
      .job_turn_lookup_used (job_turn_lookup_used)
  );

  // ==========================================================================
  // Tables and run state
  // ==========================================================================

  string         folder;
  int            stall_percent;
  bit            no_bubbles;
  longint        bubbles = 0;
  int            cases_fd;
  int            expect_fd;
  int            errors = 0;
  longint        cycles = 0;
  longint        samples_seen = 0;
  longint        samples_total = 0;
  longint        job_end             [  MAX_JOBS];
  int            job_count;
  bit            feeding_done = 1'b0;
  bit            running = 1'b0;
  longint        reset_sample = -1;
  bit            aborting = 1'b0;
  int            reset_hold = 0;
  int            resets = 0;
  bit            claimed             [         2];
  logic   [17:0] window_table        [         2] [       512];
  bit            used_table          [JOB_COPIES] [MAX_CHIRPS];

  // ==========================================================================
  // Chirp-table and window lookups, one cycle late
  // ==========================================================================

  logic          seen_copy;
  logic   [ 8:0] seen_chirp;
  logic   [ 9:0] seen_window;

  always @(posedge clk) begin
    seen_copy   <= turn_job_lookup_copy;
    seen_chirp  <= turn_job_lookup_chirp;
    seen_window <= turn_regs_win_addr;
  end

  always @(negedge clk) begin
    job_turn_lookup_used = used_table[seen_copy][seen_chirp];
    regs_turn_win_coef   = window_table[seen_window[9]][seen_window[8:0]];
  end

  // ==========================================================================
  // Doppler enable and output check
  // ==========================================================================

  task automatic check_sample();
    int got;
    int want_i;
    int want_q;
    int want_sb[SB_FIELDS];
    for (int lane = 0; lane < N_LANES; lane++) begin
      got = $fscanf(expect_fd, "%d %d", want_i, want_q);
      if (got != 2) $fatal(1, "expected samples end early at sample %0d", samples_seen);
      if ($signed(
              turn_fft_data[lane][W_DIN-1:0]
          ) != want_i || $signed(
              turn_fft_data[lane][2*W_DIN-1:W_DIN]
          ) != want_q) begin
        errors++;
        $error("sample %0d lane %0d: got (%0d, %0d), want (%0d, %0d)", samples_seen, lane,
               $signed(turn_fft_data[lane][W_DIN-1:0]),
               $signed(turn_fft_data[lane][2*W_DIN-1:W_DIN]), want_i, want_q);
      end
    end
    for (int field = 0; field < SB_FIELDS; field++) begin
      got = $fscanf(expect_fd, "%d", want_sb[field]);
      if (got != 1) $fatal(1, "bad sideband line at sample %0d", samples_seen);
    end
    if (turn_fft_sb.first != want_sb[0][0] || turn_fft_sb.last != want_sb[1][0] ||
        turn_fft_sb.row_first != want_sb[2][0] || turn_fft_sb.row_last != want_sb[3][0] ||
        turn_fft_sb.job_last != want_sb[4][0] || turn_fft_sb.read_error != want_sb[5][0] ||
        turn_fft_sb.copy != want_sb[6][0] || int'(turn_fft_sb.row) != want_sb[7] ||
        int'(turn_fft_sb.vgroup) != want_sb[8] || int'(turn_fft_sb.slot) != want_sb[9] ||
        int'(turn_fft_sb.log2n) != want_sb[10] || int'(turn_fft_sb.exponent) != want_sb[11]) begin
      errors++;
      $error("sample %0d sideband: got %p, want %p", samples_seen, turn_fft_sb, want_sb);
    end
    if (errors >= MAX_ERRORS) $fatal(1, "stopped after %0d mismatches", errors);
    samples_seen++;
  endtask

  always @(negedge clk) begin
    if (running) begin
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", WATCHDOG);
      cell_dop_en = ($urandom % 100) >= stall_percent;
      // Once the first sample has left, every advance carries one
      if (cell_dop_en && !turn_fft_valid && samples_seen > 0 && samples_seen < samples_total) begin
        bubbles++;
        if (no_bubbles) begin
          errors++;
          $error("advance without a sample after sample %0d", samples_seen);
        end
      end
      if (cell_dop_en && turn_fft_valid) begin
        if (samples_seen >= samples_total) begin
          errors++;
          $error("sample beyond the expected %0d", samples_total);
        end else begin
          check_sample();
        end
      end

      // Reset under traffic, held for a few cycles
      if (reset_hold > 0) begin
        reset_hold--;
        if (reset_hold == 0) begin
          if (turn_fetch_half_free != 2'b11 || turn_fft_valid) begin
            errors++;
            $error("in reset: halves free %b, sample valid %b", turn_fetch_half_free,
                   turn_fft_valid);
          end
          rst_n = 1'b1;
        end
      end else if (samples_seen == reset_sample) begin
        rst_n        = 1'b0;
        reset_hold   = RESET_CYCLES;
        reset_sample = -1;
        aborting     = 1'b1;
        resets++;
      end
    end
  end

  // ==========================================================================
  // Fetch model
  // ==========================================================================

  task automatic idle_fetch();
    fetch_turn_beat_valid = 1'b0;
    fetch_turn_tile_valid = 1'b0;
  endtask

  task automatic feed_tile(input int copy);
    int          got;
    int          row_first;
    int          bin_total;
    int          last;
    int          delay;
    int          beats;
    int          half;
    int          chirp;
    int          channel;
    int          beat;
    int          shift;
    int          error;
    int          gap;
    logic [31:0] words     [8];

    got = $fscanf(cases_fd, "%d %d %d %d %d", row_first, bin_total, last, delay, beats);
    if (got != 5) $fatal(1, "bad tile line");

    // A free half that this model has not claimed, picked at random. After
    // a reset the rest of the job is read from the file and dropped.
    half = aborting ? 0 : -1;
    while (half < 0 && !aborting) begin
      if (turn_fetch_half_free[0] && !claimed[0] && turn_fetch_half_free[1] && !claimed[1]) begin
        half = $urandom % 2;
      end else if (turn_fetch_half_free[0] && !claimed[0]) begin
        half = 0;
      end else if (turn_fetch_half_free[1] && !claimed[1]) begin
        half = 1;
      end else begin
        @(negedge clk);
      end
    end
    claimed[half] = 1'b1;

    for (int index = 0; index < beats; index++) begin
      got = $fscanf(
          cases_fd,
          "%d %d %d %d %d %d %h %h %h %h %h %h %h %h",
          chirp,
          channel,
          beat,
          shift,
          error,
          gap,
          words[0],
          words[1],
          words[2],
          words[3],
          words[4],
          words[5],
          words[6],
          words[7]
      );
      if (got != 14) $fatal(1, "bad beat line");
      repeat (gap) begin
        if (aborting) break;
        idle_fetch();
        @(negedge clk);
      end
      if (aborting) begin
        idle_fetch();
        continue;
      end
      fetch_turn_beat_valid   = 1'b1;
      fetch_turn_beat         = '0;
      fetch_turn_beat.half    = half[0];
      fetch_turn_beat.copy    = COPY_W'(copy);
      fetch_turn_beat.chirp   = CHIRP_W'(chirp);
      fetch_turn_beat.channel = FP_CHANNEL_W'(channel);
      fetch_turn_beat.beat    = TILE_BEAT_W'(beat);
      fetch_turn_beat.shift   = SHIFT_W'(shift);
      fetch_turn_beat.error   = error[0];
      for (int word = 0; word < 8; word++) begin
        fetch_turn_beat_data[32*word+:32] = words[word];
      end
      @(negedge clk);
    end
    idle_fetch();

    // The tile is given at least one cycle after its last beat
    repeat (delay) begin
      if (aborting) break;
      @(negedge clk);
    end
    if (aborting) begin
      claimed = '{default: 1'b0};
      return;
    end
    fetch_turn_tile_valid     = 1'b1;
    fetch_turn_tile_half      = half[0];
    fetch_turn_tile.copy      = COPY_W'(copy);
    fetch_turn_tile.row_first = ROW_W'(row_first);
    fetch_turn_tile.bin_count = TILE_BINS_W'(bin_total);
    fetch_turn_tile.last      = last[0];
    @(negedge clk);
    fetch_turn_tile_valid = 1'b0;
    claimed[half] = 1'b0;
  endtask

  task automatic feed_all();
    int got;
    int copy;
    int chirps;
    int log2nd;
    int bank;
    int frame_exp;
    int bin_total;
    int rows;
    int tiles;
    int mode;
    int slots;
    int slot_chirps;
    int log2b;
    int samples;
    int reset;
    int value;

    for (int job = 0; job < job_count; job++) begin
      got = $fscanf(
          cases_fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          copy,
          chirps,
          log2nd,
          bank,
          frame_exp,
          bin_total,
          rows,
          tiles,
          mode,
          slots,
          slot_chirps,
          log2b,
          samples,
          reset
      );
      if (got != 14) $fatal(1, "bad job line %0d", job);
      job_end[job] = (job > 0 ? job_end[job-1] : 0) + longint'(samples);

      // A copy is reused only once every block of its earlier job has left
      if (job >= 2) begin
        while (samples_seen < job_end[job-2]) @(negedge clk);
      end
      job_run[copy]             = '0;
      job_run[copy].chirps      = CHIRP_COUNT_W'(chirps);
      job_run[copy].slot_chirps = CHIRP_COUNT_W'(slot_chirps);
      job_run[copy].log2nd      = ND_LOG2_W'(log2nd);
      job_run[copy].mode        = hrs_job_mode_e'(mode);
      job_run[copy].slots       = SLOT_COUNT_W'(slots);
      job_run[copy].log2b       = 3'(log2b);
      job_run[copy].win_bank    = bank[0];
      job_run[copy].frame_exp   = W_FEXP'(frame_exp);
      job_run[copy].tile_bins   = TILE_BINS_W'(bin_total);
      job_run[copy].rows        = ROW_COUNT_W'(rows);
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        got = $fscanf(cases_fd, "%d", value);
        if (got != 1) $fatal(1, "bad slot table of job %0d", job);
        job_run[copy].slot_tx[slot] = TX_W'(value);
      end
      for (int chirp = 0; chirp < MAX_CHIRPS; chirp++) begin
        got = $fscanf(cases_fd, "%d", value);
        if (got != 1) $fatal(1, "bad chirp table of job %0d", job);
        used_table[copy][chirp] = value[0];
      end
      if (reset != 0) reset_sample = job_end[job];

      for (int tile = 0; tile < tiles; tile++) begin
        feed_tile(copy);
      end

      // The job is cut short by a reset, after which the next one starts
      if (reset != 0) begin
        while (!aborting || reset_hold > 0) @(negedge clk);
        aborting = 1'b0;
        @(negedge clk);
      end
    end
    feeding_done = 1'b1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int seed;
    int got;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    no_bubbles = $test$plusargs("no_bubbles");
    if (!$value$plusargs("cases=%s", folder)) $fatal(1, "no +cases folder");
    cases_fd  = $fopen({folder, "/cases.txt"}, "r");
    expect_fd = $fopen({folder, "/expect.txt"}, "r");
    if (cases_fd == 0 || expect_fd == 0) $fatal(1, "cannot open the cases in %s", folder);

    begin
      int channels;
      int lanes;
      got = $fscanf(cases_fd, "%d %d %d", channels, lanes, job_count);
      if (got != 3 || channels != N_CHANNELS || lanes != N_LANES || job_count > MAX_JOBS) begin
        $fatal(1, "cases are for another build");
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int entry = 0; entry < 512; entry++) begin
        got = $fscanf(cases_fd, "%d", window_table[bank][entry]);
        if (got != 1) $fatal(1, "bad window table");
      end
    end

    job_run = '{default: '0};
    claimed = '{default: 1'b0};
    used_table = '{default: 1'b0};
    idle_fetch();
    fetch_turn_beat = '0;
    fetch_turn_beat_data = '0;
    fetch_turn_tile_half = 1'b0;
    fetch_turn_tile = '0;
    cell_dop_en = 1'b0;
    job_turn_lookup_used = 1'b0;
    regs_turn_win_coef = '0;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Both halves are free once reset has left
    if (turn_fetch_half_free != 2'b11) begin
      errors++;
      $error("halves not free after reset: %b", turn_fetch_half_free);
    end

    // Every job's blocks counted before feeding, so the checker knows the end
    begin
      int probe_fd;
      int count;
      int value;
      probe_fd = $fopen({folder, "/expect.txt"}, "r");
      count = 0;
      while ($fscanf(probe_fd, "%d", value) == 1) count++;
      $fclose(probe_fd);
      samples_total = count / (2 * N_LANES + SB_FIELDS);
    end

    running = 1'b1;
    feed_all();
    while (samples_seen < samples_total) @(negedge clk);

    // Nothing more leaves, and both halves come back
    repeat (200) @(negedge clk);
    if (turn_fetch_half_free != 2'b11) begin
      errors++;
      $error("halves not free at the end: %b", turn_fetch_half_free);
    end
    if (samples_seen != samples_total) begin
      errors++;
      $error("%0d samples, want %0d", samples_seen, samples_total);
    end
    if (errors == 0) begin
      $display("TEST PASSED (%0d samples, %0d cycles, %0d empty advances, %0d resets)",
               samples_seen, cycles, bubbles, resets);
    end else begin
      $error("TEST FAILED with %0d mismatches", errors);
    end
    $finish;
  end

endmodule
