// ----------------------------------------------------------------------------
// tb_cube_fetch.sv : cube fetch against a stalling AXI read memory
// ----------------------------------------------------------------------------

module tb_cube_fetch
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int WATCHDOG   = 3_000_000
);

  localparam int MAX_JOBS = 16;
  localparam int DONE_SETTLE = 300;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  hrs_job_run_t       [   JOB_COPIES-1:0]       job_run;
  logic                                         job_fetch_hdr_valid;
  logic                                         job_fetch_hdr_copy;
  logic                                         fetch_job_hdr_ready;
  logic                                         fetch_job_hdr_valid;
  logic               [      CHIRP_W-1:0]       fetch_job_hdr_chirp;
  logic               [    HDR_WORDS-1:0][31:0] fetch_job_hdr_words;
  logic                                         fetch_job_hdr_error;
  logic                                         fetch_job_hdr_done;
  logic                                         job_fetch_tile_valid;
  hrs_tile_t                                    job_fetch_tile;
  logic                                         fetch_job_tile_ready;
  logic                                         fetch_job_lookup_valid;
  logic                                         fetch_job_lookup_copy;
  logic               [      CHIRP_W-1:0]       fetch_job_lookup_chirp;
  logic                                         job_fetch_lookup_used;
  logic signed        [      SHIFT_W-1:0]       job_fetch_lookup_shift;
  logic                                         fetch_job_reads_done;
  logic                                         fetch_job_read_error;
  logic                                         fetch_job_read_error_copy;
  logic               [              1:0]       turn_fetch_half_free;
  logic                                         fetch_turn_beat_valid;
  hrs_tile_beat_t                               fetch_turn_beat;
  logic               [FP_AXI_DATA_W-1:0]       fetch_turn_beat_data;
  logic                                         fetch_turn_tile_valid;
  logic                                         fetch_turn_tile_half;
  hrs_tile_t                                    fetch_turn_tile;
  logic                                         fetch_regs_err_valid;
  hrs_frame_err_rec_t                           fetch_regs_err;
  logic                                         fetch_regs_rresp;
  logic               [  FP_AXI_ID_W-1:0]       m_axi_arid;
  logic               [FP_AXI_ADDR_W-1:0]       m_axi_araddr;
  logic               [              7:0]       m_axi_arlen;
  logic               [              2:0]       m_axi_arsize;
  logic               [              1:0]       m_axi_arburst;
  logic               [              3:0]       m_axi_arcache;
  logic               [              2:0]       m_axi_arprot;
  logic                                         m_axi_arvalid;
  logic                                         m_axi_arready;
  logic               [  FP_AXI_ID_W-1:0]       m_axi_rid;
  logic               [FP_AXI_DATA_W-1:0]       m_axi_rdata;
  logic               [              1:0]       m_axi_rresp;
  logic                                         m_axi_rlast;
  logic                                         m_axi_rvalid;
  logic                                         m_axi_rready;

  hrs_cube_fetch #(
      .N_CHANNELS(N_CHANNELS)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .job_run                  (job_run),
      .job_fetch_hdr_valid      (job_fetch_hdr_valid),
      .job_fetch_hdr_copy       (job_fetch_hdr_copy),
      .fetch_job_hdr_ready      (fetch_job_hdr_ready),
      .fetch_job_hdr_valid      (fetch_job_hdr_valid),
      .fetch_job_hdr_chirp      (fetch_job_hdr_chirp),
      .fetch_job_hdr_words      (fetch_job_hdr_words),
      .fetch_job_hdr_error      (fetch_job_hdr_error),
      .fetch_job_hdr_done       (fetch_job_hdr_done),
      .job_fetch_tile_valid     (job_fetch_tile_valid),
      .job_fetch_tile           (job_fetch_tile),
      .fetch_job_tile_ready     (fetch_job_tile_ready),
      .fetch_job_lookup_valid   (fetch_job_lookup_valid),
      .fetch_job_lookup_copy    (fetch_job_lookup_copy),
      .fetch_job_lookup_chirp   (fetch_job_lookup_chirp),
      .job_fetch_lookup_used    (job_fetch_lookup_used),
      .job_fetch_lookup_shift   (job_fetch_lookup_shift),
      .fetch_job_reads_done     (fetch_job_reads_done),
      .fetch_job_read_error     (fetch_job_read_error),
      .fetch_job_read_error_copy(fetch_job_read_error_copy),
      .turn_fetch_half_free     (turn_fetch_half_free),
      .fetch_turn_beat_valid    (fetch_turn_beat_valid),
      .fetch_turn_beat          (fetch_turn_beat),
      .fetch_turn_beat_data     (fetch_turn_beat_data),
      .fetch_turn_tile_valid    (fetch_turn_tile_valid),
      .fetch_turn_tile_half     (fetch_turn_tile_half),
      .fetch_turn_tile          (fetch_turn_tile),
      .fetch_regs_err_valid     (fetch_regs_err_valid),
      .fetch_regs_err           (fetch_regs_err),
      .fetch_regs_rresp         (fetch_regs_rresp),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready)
  );

  // ==========================================================================
  // Settings and bookkeeping
  // ==========================================================================

  int unsigned seed;
  int errors = 0;
  int ar_stall;  // percent of cycles with ARREADY low
  int r_stall;  // percent of cycles without an R beat
  int r_every;  // an R beat at most every r_every cycles
  int lat_min;
  int lat_max;
  int min_ar_rate;  // percent of cycles with a burst taken during the 512-chirp tiles
  int want_outstanding;  // the bound must be reached exactly when set
  int cycle = 0;
  bit debug = $test$plusargs("debug");
  string dir;

  task automatic fail(input string message);
    errors++;
    if (errors < 20) begin
      $error("%s", message);
    end
  endtask

  // Beat data: word j of the beat at byte address a
  function automatic logic [FP_AXI_DATA_W-1:0] beat_data(input logic [31:0] addr);
    logic [FP_AXI_DATA_W-1:0] data;
    for (int j = 0; j < 8; j++) begin
      data[32*j+:32] = (addr * 32'h9E37_79B1) ^ (32'(j) * 32'h85EB_CA77) ^ 32'h5A5A_0000;
    end
    return data;
  endfunction

  // ==========================================================================
  // Case file and expected traffic
  // ==========================================================================

  typedef struct {
    int          copy;
    int          id;
    logic [31:0] cube_base;
    logic [31:0] chirp_stride;
    logic [31:0] channel_stride;
    int          chirps;
    int          offset;
    int          rows;
    int          tiles;
    int          tile_row[$];
    int          tile_bins[$];
    int          tile_last[$];
    bit          used[$];
    int          shift[$];
  } job_t;

  typedef struct {
    int          half;
    int          copy;
    int          chirp;
    int          channel;
    int          beat;
    int          shift;
    int          error;
    int          zero;
    logic [31:0] addr;
  } beat_t;

  job_t jobs[MAX_JOBS];
  int n_jobs;
  int channels;
  logic [31:0] err_lo[2];
  logic [31:0] err_hi[2];
  logic [31:0] exp_ar_addr[$];
  int exp_ar_len[$];
  int exp_hdr_chirp[$];
  logic [31:0] exp_hdr_addr[$];
  int exp_hdr_error[$];
  int exp_hdr_bad[$][2];
  beat_t exp_beat[$];
  int exp_tile[$][6];
  int exp_err_id[$];
  logic [31:0] exp_err_addr[$];
  int exp_done[$];

  task automatic read_case();
    int fd;
    int unsigned v[9];
    fd = $fopen({dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "no case file in %s", dir);
    void'($fscanf(
        fd, "%d %d %d %d %d %d", channels, err_lo[0], err_hi[0], err_lo[1], err_hi[1], n_jobs
    ));
    if (channels != N_CHANNELS) $fatal(1, "case is for %0d channels", channels);
    for (int j = 0; j < n_jobs; j++) begin
      void'($fscanf(
          fd, "%d %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8]
      ));
      jobs[j].copy           = v[0];
      jobs[j].id             = v[1];
      jobs[j].cube_base      = v[2];
      jobs[j].chirp_stride   = v[3];
      jobs[j].channel_stride = v[4];
      jobs[j].chirps         = v[5];
      jobs[j].offset         = v[6];
      jobs[j].rows           = v[7];
      jobs[j].tiles          = v[8];
      for (int k = 0; k < jobs[j].chirps; k++) begin
        int used;
        int shift;
        void'($fscanf(fd, "%d %d", used, shift));
        jobs[j].used.push_back(used != 0);
        jobs[j].shift.push_back(shift);
      end
      for (int t = 0; t < jobs[j].tiles; t++) begin
        int row;
        int count;
        int last;
        void'($fscanf(fd, "%d %d %d", row, count, last));
        jobs[j].tile_row.push_back(row);
        jobs[j].tile_bins.push_back(count);
        jobs[j].tile_last.push_back(last);
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/exp_ar.txt"}, "r");
    while ($fscanf(
        fd, "%d %d", v[0], v[1]
    ) == 2) begin
      exp_ar_addr.push_back(v[0]);
      exp_ar_len.push_back(v[1]);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_hdr.txt"}, "r");
    while ($fscanf(
        fd, "%d %d %d %d %d", v[0], v[1], v[2], v[3], v[4]
    ) == 5) begin
      exp_hdr_chirp.push_back(v[0]);
      exp_hdr_addr.push_back(v[1]);
      exp_hdr_error.push_back(v[2]);
      exp_hdr_bad.push_back('{v[3], v[4]});
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_beat.txt"}, "r");
    while (1) begin
      beat_t b;
      int signed shift;
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d",
              b.half,
              b.copy,
              b.chirp,
              b.channel,
              b.beat,
              shift,
              b.error,
              b.zero,
              v[0]
          ) != 9) begin
        break;
      end
      b.shift = shift;
      b.addr  = v[0];
      exp_beat.push_back(b);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_tile.txt"}, "r");
    while ($fscanf(
        fd, "%d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5]
    ) == 6) begin
      exp_tile.push_back('{v[0], v[1], v[2], v[3], v[4], v[5]});
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_err.txt"}, "r");
    while ($fscanf(
        fd, "%d %d", v[0], v[1]
    ) == 2) begin
      exp_err_id.push_back(v[0]);
      exp_err_addr.push_back(v[1]);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_done.txt"}, "r");
    while ($fscanf(
        fd, "%d", v[0]
    ) == 1) begin
      exp_done.push_back(v[0]);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Job sequencer stand-in
  // ==========================================================================

  int tiles_given = 0;  // tile hand-overs seen, all jobs
  int tiles_before[MAX_JOBS + 1];
  int reads_done_seen = 0;
  int hdr_done_seen = 0;
  int headers_seen = 0;
  bit copy_used[JOB_COPIES][$];
  int copy_shift[JOB_COPIES][$];
  int measure_job = -1;

  // Handshakes are counted on the rising edge, and the stand-in waits for
  // the count on the falling edge
  int hdr_taken = 0;
  int tiles_taken = 0;

  always @(posedge clk) begin
    if (rst_n && job_fetch_hdr_valid && fetch_job_hdr_ready) begin
      hdr_taken <= hdr_taken + 1;
    end
    if (rst_n && job_fetch_tile_valid && fetch_job_tile_ready) begin
      tiles_taken <= tiles_taken + 1;
      if (debug) begin
        $display("cycle %0d: tile %0d taken, halves free %b", cycle, tiles_taken,
                 turn_fetch_half_free);
      end
    end
    if (rst_n && fetch_turn_tile_valid && debug) begin
      $display("cycle %0d: tile handed over in half %0d", cycle, fetch_turn_tile_half);
    end
  end

  task automatic load_copy(input int j);
    hrs_job_run_t run;
    run                      = '0;
    run.id                   = JOB_ID_W'(jobs[j].id);
    run.cube_base            = jobs[j].cube_base;
    run.chirp_stride         = jobs[j].chirp_stride;
    run.channel_stride       = jobs[j].channel_stride;
    run.bin_offset           = BIN_W'(jobs[j].offset);
    run.chirps               = CHIRP_COUNT_W'(jobs[j].chirps);
    run.rows                 = ROW_COUNT_W'(jobs[j].rows);
    run.tile_bins            = TILE_BINS_W'(jobs[j].tile_bins[0]);
    // Fields the fetch must not read get random values
    run.frame                = $urandom;
    run.row_base             = $urandom;
    run.power_base           = $urandom;
    run.frame_exp            = W_FEXP'($urandom);
    job_run[jobs[j].copy]    = run;
    copy_used[jobs[j].copy]  = jobs[j].used;
    copy_shift[jobs[j].copy] = jobs[j].shift;
  endtask

  task automatic run_jobs();
    tiles_before[0] = 0;
    for (int j = 0; j < n_jobs; j++) begin
      tiles_before[j+1] = tiles_before[j] + jobs[j].tiles;
    end
    for (int j = 0; j < n_jobs; j++) begin
      // The copy is free once the job before last has handed over every tile
      if (j >= 2) begin
        while (tiles_given < tiles_before[j-1]) @(negedge clk);
      end
      // One job at a time issues reads
      if (j >= 1) begin
        while (reads_done_seen < j) @(negedge clk);
      end
      repeat ($urandom_range(0, 3)) @(negedge clk);
      load_copy(j);
      if (jobs[j].chirps == MAX_CHIRPS) begin
        measure_job = j;
      end

      job_fetch_hdr_valid = 1'b1;
      job_fetch_hdr_copy  = jobs[j].copy[0];
      @(negedge clk);
      while (hdr_taken == j) @(negedge clk);
      job_fetch_hdr_valid = 1'b0;
      job_fetch_hdr_copy  = 1'($urandom);

      while (hdr_done_seen <= j) @(negedge clk);
      for (int t = 0; t < jobs[j].tiles; t++) begin
        repeat ($urandom_range(0, 2)) @(negedge clk);
        job_fetch_tile_valid     = 1'b1;
        job_fetch_tile.copy      = COPY_W'(jobs[j].copy);
        job_fetch_tile.row_first = ROW_W'(jobs[j].tile_row[t]);
        job_fetch_tile.bin_count = TILE_BINS_W'(jobs[j].tile_bins[t]);
        job_fetch_tile.last      = jobs[j].tile_last[t] != 0;
        @(negedge clk);
        while (tiles_taken == tiles_before[j] + t) @(negedge clk);
        job_fetch_tile_valid = 1'b0;
        job_fetch_tile       = hrs_tile_t'($urandom);
      end
    end
  endtask

  // Chirp table, one cycle after the lookup
  logic lookup_q;
  logic lookup_copy_q;
  int   lookup_chirp_q;

  always @(posedge clk) begin
    lookup_q       <= rst_n && fetch_job_lookup_valid;
    lookup_copy_q  <= fetch_job_lookup_copy;
    lookup_chirp_q <= int'(fetch_job_lookup_chirp);
  end

  always @(negedge clk) begin
    if (lookup_q) begin
      if (lookup_chirp_q >= copy_used[lookup_copy_q].size()) begin
        fail($sformatf("lookup of chirp %0d of copy %0d", lookup_chirp_q, lookup_copy_q));
        job_fetch_lookup_used  <= 1'b0;
        job_fetch_lookup_shift <= '0;
      end else begin
        job_fetch_lookup_used  <= copy_used[lookup_copy_q][lookup_chirp_q];
        job_fetch_lookup_shift <= SHIFT_W'(copy_shift[lookup_copy_q][lookup_chirp_q]);
      end
    end else begin
      job_fetch_lookup_used  <= 1'($urandom);
      job_fetch_lookup_shift <= SHIFT_W'($urandom);
    end
  end

  // ==========================================================================
  // Corner turn stand-in
  // ==========================================================================

  // A half is held from its hand-over for a random time, as if read. Its
  // free flag falls one to six cycles after the hand-over, and the fetch
  // must keep out of the half from the hand-over on.
  int turn_lag [2] = '{0, 0};
  int turn_hold[2] = '{0, 0};
  bit turn_busy[2] = '{1'b0, 1'b0};

  always @(negedge clk) begin
    for (int h = 0; h < 2; h++) begin
      if (turn_busy[h]) begin
        if (turn_lag[h] > 0) begin
          turn_lag[h]--;
        end else if (turn_hold[h] == 0) begin
          turn_busy[h] = 1'b0;
        end else begin
          turn_hold[h]--;
        end
      end
      turn_fetch_half_free[h] <= !turn_busy[h] || turn_lag[h] > 0;
    end
  end

  // ==========================================================================
  // AXI read memory
  // ==========================================================================

  typedef struct {
    logic [31:0] addr;
    int          len;
    int          due;
  } burst_t;

  burst_t pending[$];
  int ar_count = 0;
  int r_beat = 0;
  int r_wait = 0;
  int outstanding = 0;
  int outstanding_max = 0;
  int last_due = 0;
  int measure_first = -1;
  int measure_last = -1;
  int measure_count = 0;

  function automatic bit read_error(input logic [31:0] addr);
    return (addr >= err_lo[0] && addr < err_hi[0]) || (addr >= err_lo[1] && addr < err_hi[1]);
  endfunction

  always @(negedge clk) begin
    m_axi_arready <= ($urandom % 100) >= ar_stall;
    m_axi_rid     <= 4'($urandom);
    if (r_wait > 0) begin
      r_wait--;
    end
    if (pending.size() != 0 && pending[0].due <= cycle && r_wait == 0 &&
        ($urandom % 100) >= r_stall) begin
      logic [31:0] addr;
      addr = pending[0].addr + 32'(32 * r_beat);
      m_axi_rvalid <= 1'b1;
      m_axi_rdata  <= beat_data(addr);
      m_axi_rresp  <= read_error(addr) ? 2'b10 : 2'b00;
      m_axi_rlast  <= r_beat == pending[0].len;
    end else begin
      m_axi_rvalid <= 1'b0;
      m_axi_rdata  <= {8{$urandom}};
      m_axi_rresp  <= 2'($urandom);
      m_axi_rlast  <= 1'($urandom);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
    end
    if (m_axi_arvalid && m_axi_arready) begin
      burst_t b;
      if (ar_count >= exp_ar_addr.size()) begin
        fail($sformatf(
             "burst %0d at %h beyond the %0d expected", ar_count, m_axi_araddr, exp_ar_addr.size()
             ));
      end else if (m_axi_araddr != exp_ar_addr[ar_count] ||
                   int'(m_axi_arlen) != exp_ar_len[ar_count]) begin
        fail($sformatf(
             "burst %0d at %h len %0d, expected %h len %0d",
             ar_count,
             m_axi_araddr,
             m_axi_arlen,
             exp_ar_addr[ar_count],
             exp_ar_len[ar_count]
             ));
      end
      if (m_axi_arid != '0 || m_axi_arsize != 3'd5 || m_axi_arburst != 2'd1 ||
          m_axi_arcache != '0 || m_axi_arprot != '0) begin
        fail($sformatf(
             "burst %0d with id %0d size %0d burst %0d cache %0d prot %0d",
             ar_count,
             m_axi_arid,
             m_axi_arsize,
             m_axi_arburst,
             m_axi_arcache,
             m_axi_arprot
             ));
      end
      b.addr = m_axi_araddr;
      b.len  = int'(m_axi_arlen);
      b.due  = cycle + $urandom_range(lat_min, lat_max);
      if (b.due < last_due) begin
        b.due = last_due;
      end
      last_due = b.due;
      pending.push_back(b);
      ar_count++;
      if (measure_job >= 0 && hdr_done_seen > measure_job && reads_done_seen <= measure_job) begin
        if (measure_first < 0) begin
          measure_first = cycle;
        end
        measure_last = cycle;
        measure_count++;
      end
    end
    if (m_axi_rvalid && m_axi_rready) begin
      r_wait <= r_every;
      if (m_axi_rlast) begin
        void'(pending.pop_front());
        r_beat <= 0;
      end else begin
        r_beat <= r_beat + 1;
      end
    end
    outstanding = outstanding + int'(m_axi_arvalid && m_axi_arready) -
        int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    if (outstanding > outstanding_max) begin
      outstanding_max = outstanding;
    end
    if (outstanding > FP_MAX_OUTSTANDING_READS) begin
      fail($sformatf("%0d bursts outstanding", outstanding));
    end
    // RREADY rises on the first clock edge after reset
    if (rst_n && cycle > 0 && !m_axi_rready) begin
      fail("rready low outside reset");
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int beat_count = 0;
  int err_count = 0;
  int read_error_pulses = 0;

  always @(posedge clk) begin
    if (rst_n) begin

      // Headers
      if (fetch_job_hdr_valid) begin
        if (headers_seen >= exp_hdr_chirp.size()) begin
          fail("header beyond those expected");
        end else begin
          logic [1:0][FP_AXI_DATA_W-1:0] want;
          for (int b = 0; b < 2; b++) begin
            want[b] = exp_hdr_bad[headers_seen][b] != 0 ? '0 :
                beat_data(exp_hdr_addr[headers_seen] + 32'(32 * b));
          end
          if (int'(fetch_job_hdr_chirp) != exp_hdr_chirp[headers_seen] ||
              int'(fetch_job_hdr_error) != exp_hdr_error[headers_seen] ||
              fetch_job_hdr_words != want) begin
            fail($sformatf(
                 "header %0d: chirp %0d error %0d, expected chirp %0d error %0d%s",
                 headers_seen,
                 fetch_job_hdr_chirp,
                 fetch_job_hdr_error,
                 exp_hdr_chirp[headers_seen],
                 exp_hdr_error[headers_seen],
                 fetch_job_hdr_words != want ? ", words differ" : ""
                 ));
          end
        end
        headers_seen++;
      end
      if (fetch_job_hdr_done) begin
        int total;
        total = 0;
        for (int j = 0; j <= hdr_done_seen && j < n_jobs; j++) begin
          total += jobs[j].chirps;
        end
        if (headers_seen != total || fetch_job_hdr_valid) begin
          fail($sformatf(
               "header pass %0d done after %0d headers, expected %0d",
               hdr_done_seen,
               headers_seen,
               total
               ));
        end
        hdr_done_seen++;
      end

      // Tile beats
      if (fetch_turn_beat_valid) begin
        if (beat_count >= exp_beat.size()) begin
          fail("tile beat beyond those expected");
        end else begin
          beat_t e;
          logic [FP_AXI_DATA_W-1:0] want;
          e = exp_beat[beat_count];
          want = e.zero != 0 ? '0 : beat_data(e.addr);
          if (int'(fetch_turn_beat.half) != e.half || int'(fetch_turn_beat.copy) != e.copy ||
              int'(fetch_turn_beat.chirp) != e.chirp ||
              int'(fetch_turn_beat.channel) != e.channel || int'(fetch_turn_beat.beat) != e.beat ||
              int'(fetch_turn_beat.shift) != e.shift || int'(fetch_turn_beat.error) != e.error ||
              fetch_turn_beat_data != want) begin
            fail($sformatf(
                 {
                   "beat %0d: half %0d copy %0d chirp %0d channel %0d beat %0d shift %0d",
                   " error %0d, expected %0d %0d %0d %0d %0d %0d %0d at %h%s"
                 },
                 beat_count,
                 fetch_turn_beat.half,
                 fetch_turn_beat.copy,
                 fetch_turn_beat.chirp,
                 fetch_turn_beat.channel,
                 fetch_turn_beat.beat,
                 fetch_turn_beat.shift,
                 fetch_turn_beat.error,
                 e.half,
                 e.copy,
                 e.chirp,
                 e.channel,
                 e.beat,
                 e.shift,
                 e.error,
                 e.addr,
                 fetch_turn_beat_data != want ? ", data differ" : ""
                 ));
          end
          if (turn_busy[fetch_turn_beat.half]) begin
            fail($sformatf(
                 "beat %0d into half %0d while the turn holds it", beat_count, fetch_turn_beat.half
                 ));
          end
        end
        beat_count++;
      end

      // Tiles
      if (fetch_turn_tile_valid) begin
        if (tiles_given >= exp_tile.size()) begin
          fail("tile beyond those expected");
        end else begin
          int e[6];
          e = exp_tile[tiles_given];
          if (int'(fetch_turn_tile_half) != e[0] || int'(fetch_turn_tile.copy) != e[1] ||
              int'(fetch_turn_tile.row_first) != e[2] || int'(fetch_turn_tile.bin_count) != e[3] ||
              int'(fetch_turn_tile.last) != e[4] ||
              beat_count - int'(fetch_turn_beat_valid) != e[5]) begin
            fail($sformatf(
                 {
                   "tile %0d: half %0d copy %0d row %0d bins %0d last %0d after %0d beats",
                   ", expected %0d %0d %0d %0d %0d after %0d"
                 },
                 tiles_given,
                 fetch_turn_tile_half,
                 fetch_turn_tile.copy,
                 fetch_turn_tile.row_first,
                 fetch_turn_tile.bin_count,
                 fetch_turn_tile.last,
                 beat_count,
                 e[0],
                 e[1],
                 e[2],
                 e[3],
                 e[4],
                 e[5]
                 ));
          end
          if (turn_busy[fetch_turn_tile_half]) begin
            fail($sformatf(
                 "tile %0d handed into half %0d while the turn holds it",
                 tiles_given,
                 fetch_turn_tile_half
                 ));
          end
          turn_busy[fetch_turn_tile_half] = 1'b1;
          turn_lag[fetch_turn_tile_half] = $urandom_range(0, 6);
          // Some holds outlast the next tile's fill, so the fetch waits
          turn_hold[fetch_turn_tile_half] = ($urandom % 100) < 30 ? $urandom_range(2000, 12000) :
              $urandom_range(2, 120);
        end
        tiles_given++;
      end

      // Reads issued
      if (fetch_job_reads_done) begin
        if (reads_done_seen >= exp_done.size()) begin
          fail("reads done beyond the jobs");
        end else if (ar_count != exp_done[reads_done_seen]) begin
          // The pulse follows the last burst's handshake, and no later burst
          // is requested before it
          fail($sformatf(
               "reads done of job %0d after %0d bursts, expected %0d",
               reads_done_seen,
               ar_count,
               exp_done[reads_done_seen]
               ));
        end
        reads_done_seen++;
      end

      // Error records
      if (fetch_regs_err_valid) begin
        if (err_count >= exp_err_id.size()) begin
          fail($sformatf("error record at %h beyond those expected", fetch_regs_err.detail));
        end else if (fetch_regs_err.code != FERR_RRESP ||
                     int'(fetch_regs_err.job) != exp_err_id[err_count] ||
                     fetch_regs_err.detail != exp_err_addr[err_count]) begin
          fail($sformatf(
               "error record %0d: code %0d job %0d at %h, expected job %0d at %h",
               err_count,
               fetch_regs_err.code,
               fetch_regs_err.job,
               fetch_regs_err.detail,
               exp_err_id[err_count],
               exp_err_addr[err_count]
               ));
        end
        err_count++;
      end
      if (fetch_regs_rresp != fetch_regs_err_valid || fetch_job_read_error != fetch_regs_err_valid) begin
        fail("rresp count, read error and error record apart");
      end
      if (fetch_job_read_error) begin
        read_error_pulses++;
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("ar_stall=%d", ar_stall)) ar_stall = 30;
    if (!$value$plusargs("r_stall=%d", r_stall)) r_stall = 30;
    if (!$value$plusargs("r_every=%d", r_every)) r_every = 1;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 1;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 60;
    if (!$value$plusargs("min_ar_rate=%d", min_ar_rate)) min_ar_rate = 0;
    if (!$value$plusargs("want_outstanding=%d", want_outstanding)) want_outstanding = 0;
    read_case();

    job_run              = '0;
    job_fetch_hdr_valid  = 1'b0;
    job_fetch_hdr_copy   = 1'b0;
    job_fetch_tile_valid = 1'b0;
    job_fetch_tile       = '0;
    m_axi_arready        = 1'b0;
    m_axi_rvalid         = 1'b0;
    m_axi_rdata          = '0;
    m_axi_rresp          = '0;
    m_axi_rlast          = 1'b0;
    m_axi_rid            = '0;
    turn_fetch_half_free = 2'b11;
    rst_n                = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (m_axi_arvalid || m_axi_rready) fail("AR valid or R ready in reset");
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    run_jobs();
    while (tiles_given < exp_tile.size() || pending.size() != 0) @(negedge clk);
    repeat (DONE_SETTLE) @(negedge clk);

    if (ar_count != exp_ar_addr.size())
      fail($sformatf("%0d bursts, expected %0d", ar_count, exp_ar_addr.size()));
    if (beat_count != exp_beat.size())
      fail($sformatf("%0d tile beats, expected %0d", beat_count, exp_beat.size()));
    if (headers_seen != exp_hdr_chirp.size())
      fail($sformatf("%0d headers, expected %0d", headers_seen, exp_hdr_chirp.size()));
    if (err_count != exp_err_id.size())
      fail($sformatf("%0d error records, expected %0d", err_count, exp_err_id.size()));
    if (reads_done_seen != n_jobs)
      fail($sformatf("%0d reads done, expected %0d", reads_done_seen, n_jobs));
    if (want_outstanding != 0 && outstanding_max != FP_MAX_OUTSTANDING_READS) begin
      fail($sformatf(
           "at most %0d bursts were outstanding, the bound is %0d",
           outstanding_max,
           FP_MAX_OUTSTANDING_READS
           ));
    end
    if (min_ar_rate != 0) begin
      int span;
      span = measure_last - measure_first + 1;
      if (measure_job < 0 || measure_count * 100 < min_ar_rate * span) begin
        fail($sformatf(
             "%0d bursts in %0d cycles on the 512-chirp tiles, below %0d%%",
             measure_count,
             span,
             min_ar_rate
             ));
      end
      $display("512-chirp tiles: %0d bursts in %0d cycles", measure_count, span);
    end
    $display("%0d bursts, %0d tile beats, %0d headers, %0d error records, at most %0d outstanding",
             ar_count, beat_count, headers_seen, err_count, outstanding_max);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
