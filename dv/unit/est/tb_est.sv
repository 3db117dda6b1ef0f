// ----------------------------------------------------------------------------
// tb_est.sv : estimator unit test against the Python model
// ----------------------------------------------------------------------------

module tb_est;
  import hrs_pkg::*;

  localparam int LOG2_NMAX = 11;
  localparam int MAX_CYCLES = 400_000;
  localparam int N_COLUMNS = 35;

  logic                                clk;
  logic                                rst_n;
  logic                                timing_est_open;
  logic                                timing_est_open_dropped;
  logic             [CBUF_ENTRY_W-1:0] timing_est_open_entry;
  hrs_chirp_rec_t                      timing_est_open_rec;
  hrs_profile_t                        timing_est_open_profile;
  hrs_coef_t                           timing_est_open_seed;
  logic                                timing_est_close;
  hrs_chirp_flags_t                    timing_est_close_flags;
  logic                                ref_est_valid;
  logic             [     INDEX_W-1:0] ref_est_index;
  logic signed      [            31:0] ref_est_residual;
  logic                                ref_est_done;
  logic             [            15:0] ref_est_jumps;
  logic                                ref_est_early_valid;
  logic             [     INDEX_W-1:0] ref_est_early_index;
  logic                                ref_est_early_done;
  logic             [  N_PROFILES-1:0] regs_est_profile_reset;
  logic             [             1:0] regs_est_basis_loaded;
  logic                                regs_basis_en;
  logic                                regs_basis_we;
  logic                                regs_basis_matrix;
  logic                                regs_basis_bank;
  logic             [   LOG2_NMAX+2:0] regs_basis_addr;
  logic             [            17:0] regs_basis_wdata;
  logic             [            17:0] est_regs_basis_rdata;
  logic             [             1:0] est_regs_basis_busy;
  logic                                est_regs_err_valid;
  hrs_err_rec_t                        est_regs_err;
  logic                                regs_est_err_ready;
  logic                                est_regs_err_lost;
  logic                                est_regs_fit_accept;
  logic                                est_regs_fit_reject;
  logic                                est_regs_irq_stale;
  logic                                est_cbuf_fit_valid;
  logic             [CBUF_ENTRY_W-1:0] est_cbuf_fit_entry;
  hrs_fit_status_t                     est_cbuf_fit;
  hrs_coef_t                           est_cbuf_coef;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrs_estimator #(
      .LOG2_NMAX(LOG2_NMAX)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timing_est_open        (timing_est_open),
      .timing_est_open_dropped(timing_est_open_dropped),
      .timing_est_open_entry  (timing_est_open_entry),
      .timing_est_open_rec    (timing_est_open_rec),
      .timing_est_open_profile(timing_est_open_profile),
      .timing_est_open_seed   (timing_est_open_seed),
      .timing_est_close       (timing_est_close),
      .timing_est_close_flags (timing_est_close_flags),
      .ref_est_valid          (ref_est_valid),
      .ref_est_index          (ref_est_index),
      .ref_est_residual       (ref_est_residual),
      .ref_est_implausible    (1'b0),
      .ref_est_done           (ref_est_done),
      .ref_est_jumps          (ref_est_jumps),
      .ref_est_early_valid    (ref_est_early_valid),
      .ref_est_early_index    (ref_est_early_index),
      .ref_est_early_done     (ref_est_early_done),
      .regs_est_profile_reset (regs_est_profile_reset),
      .regs_est_basis_loaded  (regs_est_basis_loaded),
      .regs_basis_en          (regs_basis_en),
      .regs_basis_we          (regs_basis_we),
      .regs_basis_matrix      (regs_basis_matrix),
      .regs_basis_bank        (regs_basis_bank),
      .regs_basis_addr        (regs_basis_addr),
      .regs_basis_wdata       (regs_basis_wdata),
      .est_regs_basis_rdata   (est_regs_basis_rdata),
      .est_regs_basis_busy    (est_regs_basis_busy),
      .est_regs_err_valid     (est_regs_err_valid),
      .est_regs_err           (est_regs_err),
      .regs_est_err_ready     (regs_est_err_ready),
      .est_regs_err_lost      (est_regs_err_lost),
      .est_regs_fit_accept    (est_regs_fit_accept),
      .est_regs_fit_reject    (est_regs_fit_reject),
      .est_regs_irq_stale     (est_regs_irq_stale),
      .est_cbuf_fit_valid     (est_cbuf_fit_valid),
      .est_cbuf_fit_entry     (est_cbuf_fit_entry),
      .est_cbuf_fit           (est_cbuf_fit),
      .est_cbuf_coef          (est_cbuf_coef)
  );

  // ==========================================================================
  // Expected results
  // ==========================================================================

  typedef struct {
    int     entry;
    int     decision;
    int     causes;
    longint residual;
    int     rms;
    int     fit_id;
    int     hold;
    int     jumps;
    longint coef[N_FD];
  } fit_t;

  typedef struct {
    int     code;
    int     source;
    int     frame;
    int     chirp;
    longint detail;
  } record_t;

  fit_t    fits         [         $];
  record_t records      [         $];
  longint  seeds        [N_PROFILES] [N_FD];
  int      want_rejects;
  int      want_stales;
  int      want_fits;
  int      want_accepts;
  int      errors;
  int      seen_fits;
  int      seen_rejects;
  int      seen_stales;
  int      seen_accepts;
  int      busy_run;
  int      busy_longest;
  string   folder;

  task automatic load_expected();
    int fd;
    int got;
    fit_t fit;
    record_t rec;

    fd = $fopen({folder, "/expect_fits.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expected fits in %s", folder);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d",
          fit.entry,
          fit.decision,
          fit.causes,
          fit.residual,
          fit.rms,
          fit.fit_id,
          fit.hold,
          fit.jumps
      );
      if (got != 8) break;
      for (int j = 0; j < N_FD; j++) begin
        got = $fscanf(fd, "%d", fit.coef[j]);
        if (got != 1) $fatal(1, "bad fit line in %s", folder);
      end
      fits.push_back(fit);
    end
    $fclose(fd);

    fd = $fopen({folder, "/expect_records.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expected records in %s", folder);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(fd, "%d %d %d %d %d", rec.code, rec.source, rec.frame, rec.chirp, rec.detail);
      if (got != 5) break;
      records.push_back(rec);
    end
    $fclose(fd);

    fd = $fopen({folder, "/expect_counts.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expected counts in %s", folder);
    got = $fscanf(fd, "%d %d %d %d", want_rejects, want_stales, want_fits, want_accepts);
    if (got != 4) $fatal(1, "bad counts in %s", folder);
    $fclose(fd);

    fd = $fopen({folder, "/seeds.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open seeds in %s", folder);
    for (int p = 0; p < N_PROFILES; p++) begin
      for (int j = 0; j < N_FD; j++) begin
        got = $fscanf(fd, "%d", seeds[p][j]);
        if (got != 1) $fatal(1, "bad seeds in %s", folder);
      end
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Output checks
  // ==========================================================================

  task automatic check_fit();
    fit_t                   want;
    bit                     bad;
    logic signed [W_FD-1:0] coef  [N_FD];
    int                     found;

    // A chirp without a basis is decided as soon as its reference is in, so
    // its fit can pass that of an earlier chirp in the sequencer. Fits are
    // matched in order within each chirp-buffer entry.
    found = -1;
    foreach (fits[i]) begin
      if (fits[i].entry == int'(est_cbuf_fit_entry)) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      $error("unexpected fit for entry %0d", est_cbuf_fit_entry);
      errors++;
      return;
    end
    want = fits[found];
    fits.delete(found);
    seen_fits++;
    bad = int'(est_cbuf_fit_entry) != want.entry || int'(est_cbuf_fit.decision) != want.decision
        || int'(est_cbuf_fit.reject_cause) != want.causes
        || longint'(est_cbuf_fit.residual) != want.residual
        || int'(est_cbuf_fit.rms) != want.rms || int'(est_cbuf_fit.fit_id) != want.fit_id
        || int'(est_cbuf_fit.hold_count) != want.hold || int'(est_cbuf_fit.jumps) != want.jumps;
    for (int j = 0; j < N_FD; j++) begin
      coef[j] = est_cbuf_coef[j];
      if (longint'(coef[j]) != want.coef[j]) bad = 1'b1;
    end
    if (bad) begin
      errors++;
      for (int j = 0; j < N_FD; j++) begin
        $display("fit %0d: E%0d %0d, expected %0d", seen_fits, j, coef[j], want.coef[j]);
      end
      $error(
          "fit %0d: entry %0d decision %0d causes %02h residual %0d rms %0d id %0d hold %0d jumps %0d, expected %0d %0d %02h %0d %0d %0d %0d %0d",
          seen_fits, est_cbuf_fit_entry, est_cbuf_fit.decision, est_cbuf_fit.reject_cause,
          est_cbuf_fit.residual, est_cbuf_fit.rms, est_cbuf_fit.fit_id, est_cbuf_fit.hold_count,
          est_cbuf_fit.jumps, want.entry, want.decision, want.causes, want.residual, want.rms,
          want.fit_id, want.hold, want.jumps);
    end
  endtask

  task automatic check_record();
    record_t want;
    if (records.size() == 0) begin
      $error("unexpected record, code %0d", est_regs_err.code);
      errors++;
      return;
    end
    want = records.pop_front();
    if (int'(est_regs_err.code) != want.code || int'(est_regs_err.source) != want.source
        || int'(est_regs_err.frame) != want.frame || int'(est_regs_err.chirp) != want.chirp
        || longint'(est_regs_err.detail) != want.detail) begin
      errors++;
      $error(
          "record: code %0d source %0d frame %0d chirp %0d detail %0d, expected %0d %0d %0d %0d %0d",
          est_regs_err.code, est_regs_err.source, est_regs_err.frame, est_regs_err.chirp,
          est_regs_err.detail, want.code, want.source, want.frame, want.chirp, want.detail);
    end
  endtask

  // LOADED stands in for the register file. The cases treat a bank as
  // loaded from its first carried-out host write until a block reset, so
  // the bit is set in the cycle after that write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_est_basis_loaded <= '0;
    end else if (regs_basis_en && regs_basis_we) begin
      regs_est_basis_loaded[regs_basis_bank] <= 1'b1;
    end
  end

  // Outputs are checked from the first reset on, because the design starts
  // from random state and rst_n is high for the first nanosecond
  logic started;
  logic checking;

  initial started = 1'b0;

  assign checking = started && rst_n;

  // Records are taken on the clock edge that pops them. A loss depends on
  // the pop in its cycle, so it is judged on the same edge.
  always @(posedge clk) begin
    if (checking && est_regs_err_valid && regs_est_err_ready) check_record();
    if (checking && est_regs_err_lost) begin
      errors++;
      $error("error record lost");
    end
  end

  always @(negedge clk) begin
    if (checking) begin
      if (est_cbuf_fit_valid) check_fit();
      if (est_regs_fit_reject) seen_rejects++;
      if (est_regs_fit_accept) seen_accepts++;
      if (est_regs_irq_stale) seen_stales++;
    end
  end

  // Longest decision, for the timing table of the estimator document
  always @(negedge clk) begin
    if (checking && dut.u_decide.dec_busy) begin
      busy_run++;
      if (busy_run > busy_longest) busy_longest = busy_run;
    end else begin
      busy_run = 0;
    end
  end

  // Deepest chirp queue, for the queue bound of the estimator document
  int queue_deepest;

  initial queue_deepest = 0;

  always @(negedge clk) begin
    if (checking && int'(dut.u_order_queue.fifo_count) > queue_deepest) begin
      queue_deepest = int'(dut.u_order_queue.fifo_count);
    end
  end

  // Record port backpressure, as when other units log first
  // While the case holds the port, it is opened only in a cycle in which a
  // record meets a full queue, so that the push and the pop fall together.
  logic record_hold;
  logic ready_draw;
  int   records_kept_on_pop;
  bit   record_hold_seen;

  initial begin
    record_hold         = 1'b0;
    records_kept_on_pop = 0;
    record_hold_seen    = 1'b0;
  end

  always @(negedge clk) begin
    ready_draw = ($urandom % 4) != 0;
    if (record_hold) begin
      regs_est_err_ready <= dut.dec_err_valid && dut.record_full;
    end else begin
      regs_est_err_ready <= ready_draw;
    end
  end

  always @(posedge clk) begin
    if (checking && dut.dec_err_valid && dut.record_full && regs_est_err_ready) begin
      records_kept_on_pop++;
    end
  end

  // Host table reads
  // The register file samples the read data in the cycle after the read, so
  // it is checked there and nowhere else.
  logic        read_pending;
  logic        read_check;
  logic [17:0] read_want;
  logic [17:0] read_want_q;
  int          reads_checked;

  initial reads_checked = 0;

  always @(posedge clk) begin
    if (checking && read_check) begin
      reads_checked++;
      if (est_regs_basis_rdata !== read_want_q) begin
        errors++;
        $error("table read %05h, expected %05h", est_regs_basis_rdata, read_want_q);
      end
    end
    read_check  <= read_pending && regs_basis_en && !regs_basis_we && rst_n;
    read_want_q <= read_want;
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  typedef longint stim_row_t[N_COLUMNS];

  // The extractor gives the valid, index and done of the next cycle one cycle
  // early, so the stimulus is read whole and each line also drives these
  // ports from the line after it
  task automatic early_inputs(input stim_row_t next);
    ref_est_early_valid = next[20] != 0;
    ref_est_early_index = next[20] != 0 ? INDEX_W'(next[21]) : '0;
    ref_est_early_done  = next[23] != 0;
  endtask

  task automatic idle_inputs();
    timing_est_open         = 1'b0;
    timing_est_open_dropped = 1'b0;
    timing_est_open_entry   = '0;
    timing_est_close        = 1'b0;
    ref_est_valid           = 1'b0;
    ref_est_done            = 1'b0;
    ref_est_early_valid     = 1'b0;
    ref_est_early_done      = 1'b0;
    ref_est_early_index     = '0;
    regs_est_profile_reset  = '0;
    regs_basis_en           = 1'b0;
    regs_basis_we           = 1'b0;
    read_pending            = 1'b0;
  endtask

  initial begin
    int     fd;
    int     got;
    int     cycles;
    longint v         [N_COLUMNS];
    int     seed;
    int     fit_start;
    stim_row_t rows[$];
    stim_row_t row;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("case=%s", folder)) $fatal(1, "no +case=folder");
    errors = 0;
    seen_fits = 0;
    seen_rejects = 0;
    seen_stales = 0;
    seen_accepts = 0;
    busy_run = 0;
    busy_longest = 0;
    load_expected();

    idle_inputs();
    timing_est_open_rec     = '0;
    timing_est_open_profile = '0;
    timing_est_open_seed    = '0;
    timing_est_close_flags  = '0;
    ref_est_index           = '0;
    ref_est_residual        = '0;
    ref_est_jumps           = '0;
    regs_basis_matrix       = 1'b0;
    regs_basis_bank         = 1'b0;
    regs_basis_addr         = '0;
    regs_basis_wdata        = '0;
    read_want               = '0;
    read_check              = 1'b0;
    regs_est_err_ready      = 1'b1;
    rst_n                   = 1'b1;
    #1 rst_n = 1'b0;
    started = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Fit identity preset, so that a case can reach the wrap
    fd = $fopen({folder, "/fit_start.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open fit start in %s", folder);
    got = $fscanf(fd, "%d", fit_start);
    if (got != 1) $fatal(1, "bad fit start in %s", folder);
    $fclose(fd);
    if (fit_start != 0) begin
      force dut.u_decide.fit_count_q = FIT_ID_W'(fit_start);
      @(negedge clk);
      release dut.u_decide.fit_count_q;
      @(negedge clk);
    end

    fd = $fopen({folder, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open stimulus in %s", folder);
    while (!$feof(
        fd
    )) begin
      for (int c = 0; c < N_COLUMNS; c++) begin
        got = $fscanf(fd, "%d", row[c]);
        if (got != 1) break;
      end
      if (got != 1) break;
      rows.push_back(row);
    end
    $fclose(fd);

    // The cycle before the first line gives that line's early values
    if (rows.size() > 0) early_inputs(rows[0]);
    @(negedge clk);

    cycles = 0;
    for (int line = 0; line < rows.size(); line++) begin
      v = rows[line];
      idle_inputs();
      if (line + 1 < rows.size()) early_inputs(rows[line+1]);
      // Open
      if (v[0] != 0) begin
        timing_est_open                        = 1'b1;
        timing_est_open_dropped                = v[1][0];
        timing_est_open_entry                  = CBUF_ENTRY_W'(v[2]);
        timing_est_open_rec                    = '0;
        timing_est_open_rec.profile            = PROFILE_W'(v[3]);
        timing_est_open_rec.samples            = SAMPLE_W'(v[4]);
        timing_est_open_rec.order              = 3'(v[5]);
        timing_est_open_rec.basis_bank         = v[6][0];
        timing_est_open_rec.frame              = 32'(v[13]);
        timing_est_open_rec.chirp              = 16'(v[14]);
        timing_est_open_profile                = '0;
        timing_est_open_profile.jump_limit     = 16'(v[7]);
        timing_est_open_profile.hold_limit     = 16'(v[8]);
        timing_est_open_profile.residual_limit = 32'(v[9]);
        timing_est_open_profile.gate_limit     = 32'(v[10]);
        timing_est_open_profile.track_shift    = 4'(v[11]);
        timing_est_open_profile.phase_scale    = 32'(v[12]);
        for (int j = 0; j < N_FD; j++) begin
          timing_est_open_seed[j] = W_FD'(seeds[v[3]][j]);
        end
      end
      // Close
      if (v[15] != 0) begin
        timing_est_close                     = 1'b1;
        timing_est_close_flags               = '0;
        timing_est_close_flags.short_flag[0] = v[16][0];
        timing_est_close_flags.long_flag[0]  = v[17][0];
        timing_est_close_flags.misaligned    = v[18][0];
        timing_est_close_flags.ref_clip      = v[19][0];
        // Flags of other streams never reject a fit
        timing_est_close_flags.short_flag[3] = 1'($urandom);
        timing_est_close_flags.late          = 1'($urandom);
      end
      // Residual and chirp end
      if (v[20] != 0) begin
        ref_est_valid    = 1'b1;
        ref_est_index    = INDEX_W'(v[21]);
        ref_est_residual = 32'(v[22]);
      end else begin
        ref_est_index    = INDEX_W'($urandom);
        ref_est_residual = 32'($urandom);
      end
      if (v[23] != 0) begin
        ref_est_done  = 1'b1;
        ref_est_jumps = 16'(v[24]);
      end
      regs_est_profile_reset = N_PROFILES'(v[25]);
      // Host tables
      if (v[26] != 0 || v[27] != 0) begin
        regs_basis_en     = 1'b1;
        regs_basis_we     = v[26] != 0;
        regs_basis_matrix = v[28][0];
        regs_basis_bank   = v[29][0];
        regs_basis_addr   = (LOG2_NMAX + 3)'(v[30]);
        regs_basis_wdata  = 18'(v[31]);
        read_pending      = v[27] != 0;
        read_want         = 18'(v[31]);
      end
      // Refused write, as the register file presents it
      if (v[32] != 0) begin
        regs_basis_we     = 1'b1;
        regs_basis_matrix = v[28][0];
        regs_basis_bank   = v[29][0];
        regs_basis_addr   = (LOG2_NMAX + 3)'(v[30]);
        regs_basis_wdata  = 18'(v[31]);
      end
      // Block reset for one cycle
      rst_n = v[33] == 0;
      record_hold = v[34] != 0;
      if (record_hold) record_hold_seen = 1'b1;
      @(negedge clk);
      cycles++;
    end
    idle_inputs();
    record_hold = 1'b0;
    repeat (600) @(negedge clk);

    if (record_hold_seen && records_kept_on_pop == 0) begin
      $error("no record met a pop on a full record queue");
      errors++;
    end

    if (fits.size() != 0) begin
      $error("%0d fits never came", fits.size());
      errors++;
    end
    if (records.size() != 0) begin
      $error("%0d records never came", records.size());
      errors++;
    end
    if (seen_rejects != want_rejects || seen_stales != want_stales || seen_fits != want_fits
        || seen_accepts != want_accepts) begin
      $error("counts: %0d rejects %0d stale %0d fits %0d accepts, expected %0d %0d %0d %0d",
             seen_rejects, seen_stales, seen_fits, seen_accepts, want_rejects, want_stales,
             want_fits, want_accepts);
      errors++;
    end
    $display("longest decision %0d cycles", busy_longest);
    $display("deepest chirp queue %0d chirps", queue_deepest);
    $display("table reads checked %0d", reads_checked);
    $display("records pushed on a full queue in a pop %0d", records_kept_on_pop);
    if (errors == 0) begin
      $display("TEST PASSED %0d cycles, %0d fits", cycles, seen_fits);
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
