// ----------------------------------------------------------------------------
// hrs_frame_job.sv : job checks, start rule, header pass and tile plan
// ----------------------------------------------------------------------------

module hrs_frame_job
  import hrs_frame_pkg::*;
  import hrs_macro_pkg::*;
#(
    parameter int N_CHANNELS = 16
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Range processor
    input  logic                                        range_done_valid,
    input  logic                 [          31:0]       range_done_number,
    input  logic                                        range_active,
    // Registers
    input  logic                                        regs_job_valid,
    input  hrs_job_t                                    regs_job_head,
    output logic                                        job_regs_pop,
    input  logic                                        regs_job_flush,
    output logic                                        job_regs_cpl_valid,
    output hrs_job_cpl_t                                job_regs_cpl,
    output logic                                        job_regs_irq_done,
    output logic                                        job_regs_err_valid,
    output hrs_frame_err_rec_t                          job_regs_err,
    output hrs_frame_count_evt_t                        job_regs_count,
    output logic                 [           1:0]       job_regs_status,
    output logic                 [          31:0]       job_regs_last_frame,
    output logic                                        job_regs_last_valid,
    output logic                                        job_regs_range_active_s2,
    output logic                 [           1:0]       job_regs_win_claim,
    // Cube fetch
    output hrs_job_run_t         [JOB_COPIES-1:0]       job_run,
    output logic                                        job_fetch_hdr_valid,
    output logic                                        job_fetch_hdr_copy,
    input  logic                                        fetch_job_hdr_ready,
    input  logic                                        fetch_job_hdr_valid,
    input  logic                 [   CHIRP_W-1:0]       fetch_job_hdr_chirp,
    // Words 4 to 12 and 14 and 15 carry nothing the pass checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [ HDR_WORDS-1:0][31:0] fetch_job_hdr_words,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        fetch_job_hdr_error,
    input  logic                                        fetch_job_hdr_done,
    output logic                                        job_fetch_tile_valid,
    output hrs_tile_t                                   job_fetch_tile,
    input  logic                                        fetch_job_tile_ready,
    input  logic                                        fetch_job_lookup_valid,
    input  logic                                        fetch_job_lookup_copy,
    input  logic                 [   CHIRP_W-1:0]       fetch_job_lookup_chirp,
    output logic                                        job_fetch_lookup_used,
    output logic signed          [   SHIFT_W-1:0]       job_fetch_lookup_shift,
    input  logic                                        fetch_job_reads_done,
    input  logic                                        fetch_job_read_error,
    input  logic                                        fetch_job_read_error_copy,
    // Corner turn
    input  logic                                        turn_job_lookup_copy,
    input  logic                 [   CHIRP_W-1:0]       turn_job_lookup_chirp,
    output logic                                        job_turn_lookup_used,
    // Cube writer
    input  logic                                        write_job_done,
    input  logic                                        write_job_done_copy,
    input  logic                                        write_job_error,
    input  logic                                        write_job_error_copy
);

  localparam int WORDS_PER_BIN = MAX_CHIRPS * N_CHANNELS;
  localparam int ERROR_COUNT_W = 16;
  localparam int PEAK_SUM_W = 10;
  localparam int TABLE_SHAPE = sp_best_shape(MAX_CHIRPS, W_FEXP);
  localparam int GRAIN_STEPS = MAX_TILE_BINS / 4;
  localparam int SHIFT_LIMIT = 33;

  // M_s = M / T from ceil(2^14 / T), exact for every M below 2^11
  localparam int RECIP_SHIFT = 14;
  localparam int RECIP_W = RECIP_SHIFT + 1;
  localparam int QUOTIENT_W = CHIRP_COUNT_W;
  localparam int PRODUCT_W = CHIRP_COUNT_W + RECIP_SHIFT;
  localparam logic [RECIP_W-1:0] RECIP[MAX_SLOTS+1] = '{
      15'd0,
      15'd16384,
      15'd8192,
      15'd5462,
      15'd4096,
      15'd3277,
      15'd2731,
      15'd2341,
      15'd2048,
      15'd1821,
      15'd1639,
      15'd1490,
      15'd1366
  };

  // A TDM job is decided in the head cycle of this age
  localparam int DIVIDE_LATENCY = 3;
  localparam int AGE_W = $clog2(DIVIDE_LATENCY + 1);

  typedef enum logic [2:0] {
    PASS_IDLE    = 3'd0,
    PASS_REQUEST = 3'd1,
    PASS_HEADERS = 3'd2,
    PASS_FINISH  = 3'd3,
    PASS_TILES   = 3'd4
  } pass_state_e;

  // ==========================================================================
  // Last range completion
  // ==========================================================================

  // A range reset changes range_active and the completion at any time. Both
  // are read only through synchronizers, and a completion leaving the third
  // stage is taken only while the synchronized range_active is high, which
  // drops every sample taken at the edge of a range reset.
  logic        range_active_s2;
  logic        range_done_valid_s2;
  logic [31:0] range_done_number_s2;
  logic        range_done_valid_s3;
  logic [31:0] range_done_number_s3;
  logic        last_take;
  logic [31:0] last_frame_q;
  logic        last_valid_q;

  hrs_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_active_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .data_async(range_active),
      .data_sync (range_active_s2)
  );

  // The bus is read only under range_active_s2, after a cycle to resolve
  hrs_sync #(
      .WIDTH (33),
      .STAGES(2)
  ) u_done_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .data_async({range_done_valid, range_done_number}),
      .data_sync ({range_done_valid_s2, range_done_number_s2})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_done_valid_s3 <= 1'b0;
    end else begin
      range_done_valid_s3 <= range_done_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    range_done_number_s3 <= range_done_number_s2;
  end

  assign last_take = range_done_valid_s3 && range_active_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (!range_active_s2) begin
      last_valid_q <= 1'b0;
    end else if (last_take) begin
      last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_frame_q <= '0;
    end else if (last_take) begin
      last_frame_q <= range_done_number_s3;
    end
  end

  assign job_regs_last_frame      = last_frame_q;
  assign job_regs_last_valid      = last_valid_q;
  assign job_regs_range_active_s2 = range_active_s2;

  // ==========================================================================
  // Head job
  // ==========================================================================

  logic [              JOB_REJ_W-1:0] head_causes;
  logic                               head_pass;
  logic                               head_decided;
  logic                               head_tdm;
  logic                               head_ddma;
  logic                               head_slots_legal;
  logic                               head_table_legal;
  logic                               head_bands_legal;
  logic [                2**TX_W-1:0] head_slot_used;
  logic [                2**TX_W-1:0] head_slot_mask;
  logic [                       31:0] head_doppler_size;
  logic [                       31:0] head_doppler_words;
  logic [                       31:0] head_chirp_words;
  logic [                       31:0] head_fft_channels;
  logic                               head_tdm_chirps_bad;
  logic [                        4:0] head_grain_steps;
  logic [            TILE_BINS_W-1:0] head_grain;

  // ==========================================================================
  // Chirps per slot of the head job
  // ==========================================================================

  logic [                  AGE_W-1:0] head_age_q;
  logic [          CHIRP_COUNT_W-1:0] divide_chirps_s1;
  logic [                RECIP_W-1:0] divide_recip_s1;
  logic [           SLOT_COUNT_W-1:0] divide_slots_s1;
  // The fraction below the quotient is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [              PRODUCT_W-1:0] divide_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          CHIRP_COUNT_W-1:0] divide_chirps_s2;
  logic [             QUOTIENT_W-1:0] divide_quotient_s2;
  logic [           SLOT_COUNT_W-1:0] divide_slots_s2;
  logic [QUOTIENT_W+SLOT_COUNT_W-1:0] divide_check;
  logic                               divide_exact_s3;
  logic [             QUOTIENT_W-1:0] divide_quotient_s3;

  // Cycles the head job has been at the head, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_age_q <= '0;
    end else if (!regs_job_valid || job_regs_pop) begin
      head_age_q <= '0;
    end else if (head_age_q != AGE_W'(DIVIDE_LATENCY)) begin
      head_age_q <= head_age_q + AGE_W'(1);
    end
  end

  // Reciprocal, product and check. The head is held until it leaves, so
  // each stage sees the same job and the last one is valid at age 3.
  always_ff @(posedge clk) begin
    divide_chirps_s1 <= regs_job_head.chirps;
    divide_slots_s1 <= regs_job_head.slots;
    divide_recip_s1  <= regs_job_head.slots <= SLOT_COUNT_W'(MAX_SLOTS) ?
        RECIP[regs_job_head.slots] : '0;
  end

  assign divide_product = PRODUCT_W'(divide_chirps_s1) * PRODUCT_W'(divide_recip_s1);

  always_ff @(posedge clk) begin
    divide_chirps_s2   <= divide_chirps_s1;
    divide_slots_s2    <= divide_slots_s1;
    divide_quotient_s2 <= divide_product[RECIP_SHIFT+:QUOTIENT_W];
  end

  assign divide_check = (QUOTIENT_W + SLOT_COUNT_W)'(divide_quotient_s2) *
      (QUOTIENT_W + SLOT_COUNT_W)'(divide_slots_s2);

  always_ff @(posedge clk) begin
    divide_exact_s3    <= divide_check == (QUOTIENT_W + SLOT_COUNT_W)'(divide_chirps_s2);
    divide_quotient_s3 <= divide_quotient_s2;
  end

  // ==========================================================================
  // Checks of the head job
  // ==========================================================================

  // Largest chirp count of each tile size step, floor(tile half / 4q / C)
  function automatic int grain_limit(input int step);
    return TILE_WORDS_PER_CHANNEL / (4 * step);
  endfunction

  assign head_tdm = regs_job_head.mode == MODE_TDM;
  assign head_ddma = regs_job_head.mode == MODE_DDMA;
  assign head_decided = !head_tdm || head_age_q == AGE_W'(DIVIDE_LATENCY);

  // Entries 0 to T - 1 form a permutation of 0 to T - 1 exactly when they
  // mark every slot below T and nothing else
  always_comb begin
    head_slot_used = '0;
    head_slot_mask = '0;
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      if (SLOT_COUNT_W'(slot) < regs_job_head.slots) begin
        head_slot_used[regs_job_head.slot_tx[slot]] = 1'b1;
        head_slot_mask[slot] = 1'b1;
      end
    end
  end

  assign head_slots_legal = regs_job_head.slots != '0 &&
      regs_job_head.slots <= SLOT_COUNT_W'(MAX_SLOTS);
  assign head_table_legal = head_slot_used == head_slot_mask;
  assign head_bands_legal = regs_job_head.log2b >= 3'(LOG2B_MIN) &&
      regs_job_head.log2b <= 3'(LOG2B_MAX) &&
      5'(regs_job_head.slots) < (5'd1 << regs_job_head.log2b);

  // M = 0 alone when T has no reciprocal
  assign head_tdm_chirps_bad = regs_job_head.chirps == '0 ||
      (head_slots_legal && (!divide_exact_s3 || 32'(divide_quotient_s3) > head_doppler_size));

  always_comb begin
    head_doppler_size = 32'd1 << regs_job_head.log2nd;
    head_fft_channels = head_tdm ? 32'(regs_job_head.slots) * N_CHANNELS : N_CHANNELS;
    head_doppler_words = head_doppler_size * head_fft_channels;
    head_chirp_words = 32'(regs_job_head.chirps) * N_CHANNELS;

    head_causes = '0;
    head_causes[REJ_DOPPLER_SIZE] = regs_job_head.log2nd < ND_LOG2_W'(LOG2_NDMIN) ||
        regs_job_head.log2nd > ND_LOG2_W'(LOG2_NDMAX);
    head_causes[REJ_MODE] = regs_job_head.mode == 2'd3;
    unique case (regs_job_head.mode)
      MODE_TDM:  head_causes[REJ_CHIRPS] = head_tdm_chirps_bad;
      MODE_DDMA: head_causes[REJ_CHIRPS] = 32'(regs_job_head.chirps) != head_doppler_size;
      default: begin
        head_causes[REJ_CHIRPS] = regs_job_head.chirps == '0 ||
            32'(regs_job_head.chirps) > head_doppler_size;
      end
    endcase
    head_causes[REJ_WORDS] = head_chirp_words > 32'(WORDS_PER_BIN) ||
        head_doppler_words > 32'(WORDS_PER_BIN);
    head_causes[REJ_ROWS] = regs_job_head.rows == '0 || regs_job_head.rows > ROW_COUNT_W'(MAX_ROWS);
    head_causes[REJ_OFFSET] = regs_job_head.bin_offset[1:0] != 2'b00;
    head_causes[REJ_SLOTS] = (head_tdm || head_ddma) &&
        (!head_slots_legal || !head_table_legal || (head_ddma && !head_bands_legal));
  end

  assign head_pass = head_causes == '0;

  // Tile size G = 4 x the largest step q with q x M <= 512, at most 16
  always_comb begin
    head_grain_steps = '0;
    for (int step = 1; step <= GRAIN_STEPS; step++) begin
      if (regs_job_head.chirps <= CHIRP_COUNT_W'(grain_limit(step))) begin
        head_grain_steps = 5'(step);
      end
    end
    head_grain = TILE_BINS_W'({head_grain_steps, 2'b00});
  end

  // ==========================================================================
  // Start, reject and flush
  // ==========================================================================

  logic        [JOB_COPIES-1:0] busy_q;
  logic                         next_copy_q;
  logic                         reads_done_q;
  pass_state_e                  pass_state_q;
  logic                         pass_idle;
  logic                         frame_reached;
  // Only the sign of the serial difference is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [          31:0] frame_distance;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         slot_free;
  logic                         leave_allowed;
  logic                         head_start;
  logic                         head_reject;
  logic                         head_flush;
  logic                         missing_record;

  assign pass_idle = pass_state_q == PASS_IDLE;
  assign frame_distance = last_frame_q - regs_job_head.frame;
  assign frame_reached = !regs_job_head.wait_frame || (last_valid_q && !frame_distance[31]);
  assign slot_free = pass_idle && (busy_q == '0 || ($onehot(busy_q) && reads_done_q));

  // A done job finishing in this cycle goes first, so a reject or flush
  // waits one cycle. A reject also waits for a MISSING record of this
  // cycle, because the sequencer gives one record a cycle.
  assign leave_allowed = regs_job_valid && !write_job_done;
  assign head_flush = leave_allowed && regs_job_flush;
  assign head_reject = leave_allowed && !regs_job_flush && head_decided && !head_pass &&
      !missing_record;
  assign head_start = regs_job_valid && !regs_job_flush && head_decided && head_pass &&
      frame_reached && slot_free;
  assign job_regs_pop = head_start || head_flush || head_reject;

  // ==========================================================================
  // Copies in flight
  // ==========================================================================

  hrs_job_run_t [JOB_COPIES-1:0]                    run_q;
  logic         [JOB_COPIES-1:0]                    irq_q;
  logic         [JOB_COPIES-1:0][ERROR_COUNT_W-1:0] read_errors_q;
  logic         [JOB_COPIES-1:0][ERROR_COUNT_W-1:0] write_errors_q;
  logic                                             cpl_valid_q;
  logic                                             cpl_done_q;
  logic                                             cpl_copy_q;
  hrs_job_cpl_t                                     leave_cpl_q;
  logic                                             pass_copy_q;
  logic signed  [    W_FEXP-1:0]                    pass_frame_exp;
  logic         [          15:0]                    pass_missing;
  logic                                             pass_all_missing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_copy_q <= 1'b0;
    end else if (head_start) begin
      next_copy_q <= !next_copy_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_done_q <= 1'b0;
    end else if (head_start) begin
      reads_done_q <= 1'b0;
    end else if (fetch_job_reads_done) begin
      reads_done_q <= 1'b1;
    end
  end

  for (genvar copy = 0; copy < JOB_COPIES; copy++) begin : g_copy
    logic start_here;
    logic done_here;

    assign start_here = head_start && next_copy_q == copy[0];
    assign done_here  = cpl_valid_q && cpl_done_q && cpl_copy_q == copy[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[copy] <= 1'b0;
      end else if (start_here) begin
        busy_q[copy] <= 1'b1;
      end else if (done_here) begin
        busy_q[copy] <= 1'b0;
      end
    end

    // Descriptor at the start, header results once the pass ends
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q[copy] <= '0;
        irq_q[copy] <= 1'b0;
      end else if (start_here) begin
        run_q[copy].id             <= regs_job_head.id;
        run_q[copy].frame          <= regs_job_head.frame;
        run_q[copy].cube_base      <= regs_job_head.cube_base;
        run_q[copy].chirp_stride   <= regs_job_head.chirp_stride;
        run_q[copy].channel_stride <= regs_job_head.channel_stride;
        run_q[copy].bin_offset     <= regs_job_head.bin_offset;
        run_q[copy].bin_first      <= regs_job_head.bin_first;
        run_q[copy].chirps         <= regs_job_head.chirps;
        run_q[copy].slot_chirps    <= head_tdm ? divide_quotient_s3 : regs_job_head.chirps;
        run_q[copy].slot_tx        <= regs_job_head.slot_tx;
        run_q[copy].log2nd         <= regs_job_head.log2nd;
        run_q[copy].mode           <= regs_job_head.mode;
        run_q[copy].slots          <= regs_job_head.slots;
        run_q[copy].log2b          <= regs_job_head.log2b;
        run_q[copy].win_bank       <= regs_job_head.win_bank;
        run_q[copy].rows           <= regs_job_head.rows;
        run_q[copy].tile_bins      <= head_grain;
        run_q[copy].frame_exp      <= '0;
        run_q[copy].missing        <= '0;
        run_q[copy].all_missing    <= 1'b0;
        run_q[copy].row_base       <= regs_job_head.row_base;
        run_q[copy].row_stride     <= regs_job_head.row_stride;
        run_q[copy].power_base     <= regs_job_head.power_base;
        run_q[copy].power_stride   <= regs_job_head.power_stride;
        irq_q[copy]                <= regs_job_head.irq;
      end else if (pass_state_q == PASS_FINISH && pass_copy_q == copy[0]) begin
        run_q[copy].frame_exp   <= pass_frame_exp;
        run_q[copy].missing     <= pass_missing;
        run_q[copy].all_missing <= pass_all_missing;
      end
    end

    // Error bursts, saturating
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_errors_q[copy] <= '0;
      end else if (start_here) begin
        read_errors_q[copy] <= '0;
      end else if (fetch_job_read_error && fetch_job_read_error_copy == copy[0] &&
                   read_errors_q[copy] != '1) begin
        read_errors_q[copy] <= read_errors_q[copy] + ERROR_COUNT_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_errors_q[copy] <= '0;
      end else if (start_here) begin
        write_errors_q[copy] <= '0;
      end else if (write_job_error && write_job_error_copy == copy[0] &&
                   write_errors_q[copy] != '1) begin
        write_errors_q[copy] <= write_errors_q[copy] + ERROR_COUNT_W'(1);
      end
    end
  end

  assign job_run = run_q;

  // Banks in use, the start cycle included
  for (genvar bank = 0; bank < 2; bank++) begin : g_claim
    assign job_regs_win_claim[bank] =
        (busy_q[0] && run_q[0].win_bank == bank[0]) ||
        (busy_q[1] && run_q[1].win_bank == bank[0]) ||
        (head_start && regs_job_head.win_bank == bank[0]);
  end

  assign job_regs_status = {!pass_idle && pass_state_q != PASS_TILES, busy_q != '0};

  // ==========================================================================
  // Completion
  // ==========================================================================

  // A record leaves one cycle after its job finishes, so the error counts
  // take a write error of the done cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
      cpl_done_q  <= 1'b0;
      cpl_copy_q  <= 1'b0;
      leave_cpl_q <= '0;
    end else begin
      cpl_valid_q <= write_job_done || head_flush || head_reject;
      cpl_done_q  <= write_job_done;
      if (write_job_done) begin
        cpl_copy_q <= write_job_done_copy;
      end
      if (head_flush || head_reject) begin
        leave_cpl_q              <= '0;
        leave_cpl_q.id           <= regs_job_head.id;
        leave_cpl_q.frame        <= regs_job_head.frame;
        leave_cpl_q.status       <= head_flush ? JOB_FLUSHED : JOB_REJECTED;
        leave_cpl_q.reject_cause <= head_flush ? '0 : head_causes;
      end
    end
  end

  always_comb begin
    if (cpl_done_q) begin
      job_regs_cpl              = '0;
      job_regs_cpl.id           = run_q[cpl_copy_q].id;
      job_regs_cpl.status       = JOB_DONE;
      job_regs_cpl.frame        = run_q[cpl_copy_q].frame;
      job_regs_cpl.rows         = run_q[cpl_copy_q].rows;
      job_regs_cpl.missing      = run_q[cpl_copy_q].missing;
      job_regs_cpl.read_errors  = read_errors_q[cpl_copy_q];
      job_regs_cpl.write_errors = write_errors_q[cpl_copy_q];
    end else begin
      job_regs_cpl = leave_cpl_q;
    end
  end

  assign job_regs_cpl_valid = cpl_valid_q;
  assign job_regs_irq_done  = cpl_valid_q && cpl_done_q && irq_q[cpl_copy_q];

  // ==========================================================================
  // Error records and count events
  // ==========================================================================

  hrs_frame_err_rec_t   err_q;
  logic                 err_valid_q;
  hrs_frame_count_evt_t count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
      count_q     <= '0;
    end else begin
      err_valid_q      <= head_reject || missing_record;
      count_q          <= '0;
      count_q.job_done <= cpl_valid_q && cpl_done_q;
      count_q.rejected <= head_reject;
      count_q.flushed  <= head_flush;
      if (missing_record) begin
        count_q.missing <= pass_missing;
      end
      if (missing_record) begin
        err_q.code   <= FERR_MISSING;
        err_q.job    <= run_q[pass_copy_q].id;
        err_q.detail <= 32'(pass_missing);
      end else if (head_reject) begin
        err_q.code   <= FERR_REJECT;
        err_q.job    <= regs_job_head.id;
        err_q.detail <= 32'(head_causes);
      end
    end
  end

  assign job_regs_err_valid = err_valid_q;
  assign job_regs_err       = err_q;
  assign job_regs_count     = count_q;

  // ==========================================================================
  // Header pass
  // ==========================================================================

  logic        [           31:0] pass_frame;
  logic        [      BIN_W-1:0] pass_bin_first;
  logic        [ROW_COUNT_W-1:0] pass_rows;
  logic        [TILE_BINS_W-1:0] pass_grain;
  logic        [            1:0] pass_profile_q;
  logic        [            3:0] pass_log2n_q;
  logic        [           11:0] pass_samples_q;
  logic        [           12:0] pass_need_bins_q;
  logic                          done_seen_q;
  logic                          hdr_valid_q;
  logic        [    CHIRP_W-1:0] hdr_chirp_q;
  logic                          hdr_used_q;
  logic signed [     W_FEXP-1:0] hdr_exp_q;
  logic signed [ PEAK_SUM_W-1:0] hdr_peak_q;
  logic                          hdr_used;
  logic signed [ PEAK_SUM_W-1:0] hdr_peak;
  logic signed [ PEAK_SUM_W-1:0] peak_max_q;
  logic                          any_used_q;
  logic        [      CHIRP_W:0] missing_q;
  logic        [        ROW_W:0] tile_row_q;
  logic        [        ROW_W:0] tile_left;
  logic                          tile_last;
  logic signed [ PEAK_SUM_W-1:0] frame_exp_wide;

  assign pass_frame     = run_q[pass_copy_q].frame;
  assign pass_bin_first = run_q[pass_copy_q].bin_first;
  assign pass_rows      = run_q[pass_copy_q].rows;
  assign pass_grain     = run_q[pass_copy_q].tile_bins;

  // Header checks, in the cycle of the pulse
  always_comb begin
    hdr_used = !fetch_job_hdr_error &&
        fetch_job_hdr_words[0] == pass_frame &&
        fetch_job_hdr_words[1][15:0] == 16'(fetch_job_hdr_chirp) &&
        fetch_job_hdr_words[1][17:16] == pass_profile_q &&
        fetch_job_hdr_words[1][23:20] == pass_log2n_q &&
        fetch_job_hdr_words[2][11:0] == pass_samples_q &&
        fetch_job_hdr_words[3][10:0] == pass_bin_first &&
        13'(fetch_job_hdr_words[2][27:16]) >= pass_need_bins_q;
    hdr_peak = signed'({4'b0000, fetch_job_hdr_words[13][5:0]}) +
        signed'({{2{fetch_job_hdr_words[1][31]}}, fetch_job_hdr_words[1][31:24]});
  end

  // The expected header fields are not part of job_run, so the pass keeps
  // them from the head at the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_copy_q      <= 1'b0;
      pass_profile_q   <= '0;
      pass_log2n_q     <= '0;
      pass_samples_q   <= '0;
      pass_need_bins_q <= '0;
    end else if (head_start) begin
      pass_copy_q      <= next_copy_q;
      pass_profile_q   <= regs_job_head.profile;
      pass_log2n_q     <= regs_job_head.log2n;
      pass_samples_q   <= regs_job_head.samples;
      pass_need_bins_q <= 13'(regs_job_head.bin_offset) + 13'(regs_job_head.rows);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_q <= 1'b0;
      hdr_chirp_q <= '0;
      hdr_used_q  <= 1'b0;
      hdr_exp_q   <= '0;
      hdr_peak_q  <= '0;
    end else begin
      hdr_valid_q <= fetch_job_hdr_valid && pass_state_q == PASS_HEADERS;
      if (fetch_job_hdr_valid) begin
        hdr_chirp_q <= fetch_job_hdr_chirp;
        hdr_used_q  <= hdr_used;
        hdr_exp_q   <= signed'(fetch_job_hdr_words[1][31:24]);
        hdr_peak_q  <= hdr_peak;
      end
    end
  end

  // Running results of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_max_q <= '0;
      any_used_q <= 1'b0;
      missing_q  <= '0;
    end else if (pass_state_q == PASS_REQUEST) begin
      peak_max_q <= '0;
      any_used_q <= 1'b0;
      missing_q  <= '0;
    end else if (hdr_valid_q) begin
      if (hdr_used_q) begin
        any_used_q <= 1'b1;
        if (!any_used_q || hdr_peak_q > peak_max_q) begin
          peak_max_q <= hdr_peak_q;
        end
      end else begin
        missing_q <= missing_q + (CHIRP_W + 1)'(1);
      end
    end
  end

  // Frame exponent, saturated to its field
  localparam int FEXP_MAX = 2 ** (W_FEXP - 1) - 1;
  localparam int FEXP_MIN = -(2 ** (W_FEXP - 1));

  always_comb begin
    frame_exp_wide = peak_max_q - PEAK_SUM_W'(TILE_ALIGN);
    if (!any_used_q) begin
      pass_frame_exp = '0;
    end else if (frame_exp_wide > PEAK_SUM_W'(FEXP_MAX)) begin
      pass_frame_exp = W_FEXP'(FEXP_MAX);
    end else if (frame_exp_wide < PEAK_SUM_W'(FEXP_MIN)) begin
      pass_frame_exp = W_FEXP'(FEXP_MIN);
    end else begin
      pass_frame_exp = W_FEXP'(frame_exp_wide);
    end
    pass_missing     = 16'(missing_q);
    pass_all_missing = !any_used_q;
  end

  assign missing_record = pass_state_q == PASS_FINISH && missing_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= 1'b0;
    end else if (pass_state_q == PASS_REQUEST) begin
      done_seen_q <= 1'b0;
    end else if (fetch_job_hdr_done && pass_state_q == PASS_HEADERS) begin
      done_seen_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Pass sequence and tile plan
  // ==========================================================================

  assign tile_left = (ROW_W + 1)'(pass_rows) - tile_row_q;
  assign tile_last = tile_left <= (ROW_W + 1)'(pass_grain);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_state_q <= PASS_IDLE;
      tile_row_q   <= '0;
    end else begin
      unique case (pass_state_q)
        PASS_IDLE: begin
          if (head_start) begin
            pass_state_q <= PASS_REQUEST;
          end
        end
        PASS_REQUEST: begin
          if (fetch_job_hdr_ready) begin
            pass_state_q <= PASS_HEADERS;
          end
        end
        PASS_HEADERS: begin
          // The last header has left the check stage and updated the results
          if (done_seen_q && !fetch_job_hdr_valid && !hdr_valid_q) begin
            pass_state_q <= PASS_FINISH;
          end
        end
        PASS_FINISH: begin
          pass_state_q <= PASS_TILES;
          tile_row_q   <= '0;
        end
        PASS_TILES: begin
          if (fetch_job_tile_ready) begin
            tile_row_q <= tile_row_q + (ROW_W + 1)'(pass_grain);
            if (tile_last) begin
              pass_state_q <= PASS_IDLE;
            end
          end
        end
        default: pass_state_q <= PASS_IDLE;
      endcase
    end
  end

  assign job_fetch_hdr_valid = pass_state_q == PASS_REQUEST;
  assign job_fetch_hdr_copy  = pass_copy_q;

  always_comb begin
    job_fetch_tile_valid     = pass_state_q == PASS_TILES;
    job_fetch_tile.copy      = pass_copy_q;
    job_fetch_tile.row_first = tile_row_q[ROW_W-1:0];
    job_fetch_tile.bin_count = tile_last ? TILE_BINS_W'(tile_left) : pass_grain;
    job_fetch_tile.last      = tile_last;
  end

  // ==========================================================================
  // Chirp table
  // ==========================================================================

  // Output exponents in one macro per copy; used flags in flops, because
  // the fetch and the corner turn can read one copy in the same cycle
  logic        [MAX_CHIRPS-1:0]             used_q           [JOB_COPIES];
  logic        [JOB_COPIES-1:0][W_FEXP-1:0] table_rdata;
  logic                                     fetch_lookup_q;
  logic                                     fetch_copy_q;
  logic                                     fetch_used_q;
  logic                                     turn_used_q;
  logic signed [      W_FEXP:0]             fetch_shift_wide;

  for (genvar copy = 0; copy < JOB_COPIES; copy++) begin : g_table
    logic table_write;
    logic table_read;

    assign table_write = hdr_valid_q && pass_copy_q == copy[0];
    assign table_read  = fetch_job_lookup_valid && fetch_job_lookup_copy == copy[0];

    hrs_macro_sp #(
        .SHAPE(TABLE_SHAPE)
    ) exponents (
        .clk        (clk),
        .macro_ce   (table_write || table_read),
        .macro_we   (table_write),
        .macro_addr (table_write ? hdr_chirp_q : fetch_job_lookup_chirp),
        .macro_wdata(hdr_exp_q),
        .macro_rdata(table_rdata[copy])
    );

    always_ff @(posedge clk) begin
      if (table_write) begin
        used_q[copy][hdr_chirp_q] <= hdr_used_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_lookup_q <= 1'b0;
      fetch_copy_q   <= 1'b0;
      fetch_used_q   <= 1'b0;
      turn_used_q    <= 1'b0;
    end else begin
      fetch_lookup_q <= fetch_job_lookup_valid;
      if (fetch_job_lookup_valid) begin
        fetch_copy_q <= fetch_job_lookup_copy;
        fetch_used_q <= used_q[fetch_job_lookup_copy][fetch_job_lookup_chirp] &&
            CHIRP_COUNT_W'(fetch_job_lookup_chirp) < run_q[fetch_job_lookup_copy].chirps;
      end
      turn_used_q <= used_q[turn_job_lookup_copy][turn_job_lookup_chirp] &&
          CHIRP_COUNT_W'(turn_job_lookup_chirp) < run_q[turn_job_lookup_copy].chirps;
    end
  end

  // s_k = E_f - e_k, clamped to the shift field and to 33, past which a
  // word aligns to zero
  always_comb begin
    fetch_shift_wide = signed'({run_q[fetch_copy_q].frame_exp[W_FEXP-1], run_q[fetch_copy_q].frame_exp}) -
        signed'({table_rdata[fetch_copy_q][W_FEXP-1], table_rdata[fetch_copy_q]});
    if (!fetch_lookup_q) begin
      job_fetch_lookup_shift = '0;
    end else if (fetch_shift_wide > (W_FEXP + 1)'(SHIFT_LIMIT)) begin
      job_fetch_lookup_shift = SHIFT_W'(SHIFT_LIMIT);
    end else if (fetch_shift_wide < -(W_FEXP + 1)'(2 ** (SHIFT_W - 1))) begin
      job_fetch_lookup_shift = SHIFT_W'(-(2 ** (SHIFT_W - 1)));
    end else begin
      job_fetch_lookup_shift = SHIFT_W'(fetch_shift_wide);
    end
  end

  assign job_fetch_lookup_used = fetch_lookup_q && fetch_used_q;
  assign job_turn_lookup_used  = turn_used_q;

endmodule
