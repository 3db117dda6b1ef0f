// ----------------------------------------------------------------------------
// tb_mitigate.sv : interference mitigation against the model
// ----------------------------------------------------------------------------

module tb_mitigate;
  import hrs_pkg::*;

  localparam int N_CHANNELS = 16;
  localparam int N_LANES = 2;
  localparam int MAX_CYCLES = 2000000;
  localparam int DRAIN_CYCLES = 400;

  logic                                                clk;
  logic                                                rst_n;
  logic                                                be_en;
  hrs_slot_t      [N_SLOTS-1:0]                        mit_in_slots;
  logic                                                mit_in_valid;
  hrs_cbuf_word_t [N_LANES-1:0]                        mit_in_data;
  hrs_block_sb_t                                       mit_in_sb;
  logic                                                mit_out_valid;
  hrs_cbuf_word_t [N_LANES-1:0]                        mit_out_data;
  hrs_block_sb_t                                       mit_out_sb;
  logic           [N_SLOTS-1:0][MAX_CHANNELS-1:0][7:0] mit_dma_bursts;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrs_mitigate #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_en         (be_en),
      .mit_in_slots  (mit_in_slots),
      .mit_in_valid  (mit_in_valid),
      .mit_in_data   (mit_in_data),
      .mit_in_sb     (mit_in_sb),
      .mit_out_valid (mit_out_valid),
      .mit_out_data  (mit_out_data),
      .mit_out_sb    (mit_out_sb),
      .mit_dma_bursts(mit_dma_bursts)
  );

  // ==========================================================================
  // Expected beats
  // ==========================================================================

  typedef struct {
    hrs_cbuf_word_t [N_LANES-1:0] data;
    logic                         first;
    logic                         last;
    int                           group;
    int                           slot;
    int                           bursts[N_LANES];
  } beat_t;

  beat_t expected      [$];
  int    errors;
  int    checked;
  int    stall_percent;
  string folder;

  function automatic hrs_cbuf_word_t make_word(input int i, input int q, input int clip);
    hrs_cbuf_word_t word;
    word.i = W_COND'(i);
    word.q = W_COND'(q);
    word.clip = clip[0];
    return word;
  endfunction

  task automatic load_expected(input string path, input int log2n_of_slot[N_SLOTS]);
    int    fd;
    int    got;
    string kind;
    int    group;
    int    slot;
    int    counts  [  N_LANES];
    int    values  [3*N_LANES];
    int    n_total;
    beat_t beat;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(fd, "%s", kind);
      if (got != 1) break;
      if (kind != "B") $fatal(1, "bad block record %s in %s", kind, path);
      got = $fscanf(fd, "%d %d %d %d", group, slot, counts[0], counts[1]);
      if (got != 4) $fatal(1, "bad block header in %s", path);
      n_total = 1 << log2n_of_slot[slot];
      for (int n = 0; n < n_total; n++) begin
        got = $fscanf(
            fd,
            "%d %d %d %d %d %d",
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5]
        );
        if (got != 6) $fatal(1, "short block in %s", path);
        for (int lane = 0; lane < N_LANES; lane++) begin
          beat.data[lane]   = make_word(values[3*lane], values[3*lane+1], values[3*lane+2]);
          beat.bursts[lane] = (n == n_total - 1) ? counts[lane] : 0;
        end
        beat.first = n == 0;
        beat.last  = n == n_total - 1;
        beat.group = group;
        beat.slot  = slot;
        expected.push_back(beat);
      end
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Output check
  // ==========================================================================

  // The burst counts of a block reach the table on the edge that takes its
  // last sample, so they are compared one edge later.
  bit    table_pending;
  beat_t table_beat;

  always @(posedge clk) begin
    if (rst_n && table_pending) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        int channel;
        channel = table_beat.group * N_LANES + lane;
        if (int'(mit_dma_bursts[table_beat.slot][channel]) != table_beat.bursts[lane]) begin
          $error("slot %0d channel %0d: %0d bursts in the table, expected %0d", table_beat.slot,
                 channel, mit_dma_bursts[table_beat.slot][channel], table_beat.bursts[lane]);
          errors++;
        end
      end
      table_pending <= 1'b0;
    end
  end

  always @(posedge clk) begin
    beat_t beat;
    if (rst_n && be_en && mit_out_valid) begin
      if (expected.size() == 0) begin
        $error("unexpected output beat");
        errors++;
      end else begin
        beat = expected.pop_front();
        checked++;
        for (int lane = 0; lane < N_LANES; lane++) begin
          if (mit_out_data[lane] !== beat.data[lane]) begin
            if (errors < 20) begin
              $error("beat %0d lane %0d: %h %h %h, expected %h %h %h", checked, lane,
                     mit_out_data[lane].i, mit_out_data[lane].q, mit_out_data[lane].clip,
                     beat.data[lane].i, beat.data[lane].q, beat.data[lane].clip);
            end
            errors++;
          end
        end
        if (beat.last) begin
          table_beat    <= beat;
          table_pending <= 1'b1;
        end
        if (mit_out_sb.first != beat.first || mit_out_sb.last != beat.last
            || int'(mit_out_sb.group) != beat.group || int'(mit_out_sb.slot) != beat.slot) begin
          $error("beat %0d: sideband differs", checked);
          errors++;
        end
      end
    end
  end

  // ==========================================================================
  // Enable pattern
  // ==========================================================================

  always @(negedge clk) begin
    be_en <= ($urandom_range(99) >= stall_percent);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic drive_beat(input hrs_cbuf_word_t [N_LANES-1:0] data, input hrs_block_sb_t sb);
    mit_in_valid = 1'b1;
    mit_in_data = data;
    mit_in_sb = sb;
    @(posedge clk);
    while (!be_en) @(posedge clk);
    @(negedge clk);
    mit_in_valid = 1'b0;
  endtask

  initial begin
    int fd;
    int got;
    int seed;
    int log2n_of_slot[N_SLOTS];
    int samples;
    int log2n;
    int enable;
    int mode;
    int threshold;
    int level_seed;
    int anchor;
    string kind;
    int group;
    int slot;
    int chirp_last;
    int gap;
    int exponent;
    int values[3*N_LANES];
    hrs_block_sb_t sb;
    hrs_cbuf_word_t [N_LANES-1:0] data;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("case=%s", folder)) $fatal(1, "no +case=folder");
    errors = 0;
    checked = 0;
    stall_percent = 0;

    fd = $fopen({folder, "/stall.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open stall.txt in %s", folder);
    begin
      real stall;
      got = $fscanf(fd, "%f", stall);
      stall_percent = int'(stall * 100.0);
    end
    $fclose(fd);

    mit_in_slots = '0;
    fd = $fopen({folder, "/slots.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open slots.txt in %s", folder);
    for (int s = 0; s < N_SLOTS; s++) begin
      got = $fscanf(fd, "%d %d %d %d %d %d %d", samples, log2n, enable, mode, threshold, level_seed,
                    anchor);
      if (got != 7) $fatal(1, "bad slot %0d", s);
      mit_in_slots[s].rec.samples = SAMPLE_W'(samples);
      mit_in_slots[s].rec.log2n = LOG2N_W'(log2n);
      mit_in_slots[s].rec.mit.enable = enable[0];
      mit_in_slots[s].rec.mit.mode = hrs_mit_mode_e'(mode[0]);
      mit_in_slots[s].rec.mit.threshold = 8'(threshold);
      mit_in_slots[s].rec.mit.level_seed = 16'(level_seed);
      mit_in_slots[s].rec.mit.anchor = 2'(anchor);
      log2n_of_slot[s] = log2n;
    end
    $fclose(fd);
    load_expected({folder, "/expect.txt"}, log2n_of_slot);

    mit_in_valid = 1'b0;
    mit_in_data = '0;
    mit_in_sb = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fd = $fopen({folder, "/blocks.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open blocks.txt in %s", folder);
    forever begin
      got = $fscanf(fd, "%s", kind);
      if (got != 1 || kind == "E") break;
      got = $fscanf(fd, "%d %d %d %d %d %d", group, slot, log2n, chirp_last, gap, exponent);
      if (got != 6) $fatal(1, "bad block header");
      repeat (gap) @(negedge clk);
      sb = '0;
      sb.group = CHANNEL_W'(group);
      sb.slot = SLOT_W'(slot);
      sb.log2n = LOG2N_W'(log2n);
      sb.chirp_last = chirp_last[0];
      sb.exponent = W_EXP'(exponent);
      for (int n = 0; n < (1 << log2n); n++) begin
        got = $fscanf(
            fd,
            "%d %d %d %d %d %d",
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5]
        );
        if (got != 6) $fatal(1, "short block");
        for (int lane = 0; lane < N_LANES; lane++) begin
          data[lane] = make_word(values[3*lane], values[3*lane+1], values[3*lane+2]);
        end
        sb.first = n == 0;
        sb.last  = n == (1 << log2n) - 1;
        drive_beat(data, sb);
      end
    end
    $fclose(fd);

    repeat (DRAIN_CYCLES) @(negedge clk);
    stall_percent = 0;
    repeat (DRAIN_CYCLES) @(negedge clk);

    if (expected.size() != 0) begin
      $error("%0d expected beats never came", expected.size());
      errors++;
    end
    $display("checked %0d beats, %0d errors", checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

endmodule
