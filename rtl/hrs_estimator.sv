// ----------------------------------------------------------------------------
// hrs_estimator.sv : polynomial fit of the reference residual phase
// ----------------------------------------------------------------------------

module hrs_estimator
  import hrs_pkg::*;
#(
    parameter int LOG2_NMAX = 11,
    // Cycles from timing_est_close to the chirp's ref_est_done, at most
    parameter int CLOSE_TO_DONE = 33
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Chirp events from chirp timing
    input  logic                                timing_est_open,
    input  logic                                timing_est_open_dropped,
    input  logic             [CBUF_ENTRY_W-1:0] timing_est_open_entry,
    // verilator lint_off UNUSEDSIGNAL
    // The record and profile are shared types, of which only the fit fields
    // are read here.
    input  hrs_chirp_rec_t                      timing_est_open_rec,
    input  hrs_profile_t                        timing_est_open_profile,
    // verilator lint_on UNUSEDSIGNAL
    input  hrs_coef_t                           timing_est_open_seed,
    input  logic                                timing_est_close,
    // verilator lint_off UNUSEDSIGNAL
    // Only the flags that reject a fit are kept
    input  hrs_chirp_flags_t                    timing_est_close_flags,
    // verilator lint_on UNUSEDSIGNAL
    // Residuals from the reference extractor
    input  logic                                ref_est_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The small build uses the low LOG2_NMAX bits of the index
    input  logic             [     INDEX_W-1:0] ref_est_index,
    // verilator lint_on UNUSEDSIGNAL
    input  logic signed      [            31:0] ref_est_residual,
    input  logic                                ref_est_implausible,
    input  logic                                ref_est_done,
    input  logic             [            15:0] ref_est_jumps,
    // The valid, index and done of the next cycle, which the extractor knows
    // one cycle ahead, so that the basis read leaves registers
    input  logic                                ref_est_early_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The small build uses the low LOG2_NMAX bits of the index
    input  logic             [     INDEX_W-1:0] ref_est_early_index,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                ref_est_early_done,
    // Register file
    input  logic             [  N_PROFILES-1:0] regs_est_profile_reset,
    input  logic             [             1:0] regs_est_basis_loaded,
    input  logic                                regs_basis_en,
    input  logic                                regs_basis_we,
    input  logic                                regs_basis_matrix,
    input  logic                                regs_basis_bank,
    input  logic             [   LOG2_NMAX+2:0] regs_basis_addr,
    input  logic             [            17:0] regs_basis_wdata,
    output logic             [            17:0] est_regs_basis_rdata,
    output logic             [             1:0] est_regs_basis_busy,
    output logic                                est_regs_err_valid,
    output hrs_err_rec_t                        est_regs_err,
    input  logic                                regs_est_err_ready,
    output logic                                est_regs_err_lost,
    output logic                                est_regs_fit_accept,
    output logic                                est_regs_fit_reject,
    output logic                                est_regs_irq_stale,
    // Chirp buffer
    output logic                                est_cbuf_fit_valid,
    output logic             [CBUF_ENTRY_W-1:0] est_cbuf_fit_entry,
    output hrs_fit_status_t                     est_cbuf_fit,
    output hrs_coef_t                           est_cbuf_coef
);

  // A chirp waits here from its open to the cycle in which its reference
  // completes. Chirps close at most one a cycle, so an open finds at most the
  // chirps of the last CLOSE_TO_DONE + 1 closes, one of them leaving in that
  // cycle, which the FIFO does not count as free.
  localparam int CHIRP_DEPTH = CLOSE_TO_DONE + 3;
  localparam int DECISION_DEPTH = CBUF_ENTRIES;
  localparam int RECORD_DEPTH = 4;
  localparam int N_BUFFERS = 2;
  localparam int CHIRP_COUNT_W = $clog2(CHIRP_DEPTH + 1);
  localparam int CHIRP_INDEX_W = $clog2(CHIRP_DEPTH);
  localparam int FLIGHT_W = $clog2(CHIRP_DEPTH + CBUF_ENTRIES + 1);

  // Implausible samples still enter the fit with their coasted residual
  logic unused_implausible;
  assign unused_implausible = ref_est_implausible;

  // ==========================================================================
  // Chirps between open and reference complete
  // ==========================================================================

  // Every chirp in order, few bits each
  typedef struct packed {
    logic                    written;
    logic                    dropped;
    logic                    projected;
    logic [CBUF_ENTRY_W-1:0] entry;
    logic                    basis_bank;
    logic [PROFILE_W-1:0]    profile;
  } chirp_order_t;

  // Flags that reject a fit
  typedef struct packed {
    logic misaligned;
    logic ref_clip;
    logic long_flag;
    logic short_flag;
  } close_flags_t;

  // Fit settings of a chirp with a chirp-buffer entry
  typedef struct packed {
    logic [11:0]          frame;
    logic [11:0]          chirp;
    logic [PROFILE_W-1:0] profile;
    logic [SAMPLE_W-1:0]  samples;
    logic [2:0]           order;
    logic                 basis_bank;
    logic [15:0]          jump_limit;
    logic [15:0]          hold_limit;
    logic [31:0]          residual_limit;
    logic [31:0]          gate_limit;
    logic [3:0]           track_shift;
    logic [31:0]          phase_scale;
    logic                 reset;
  } fit_info_t;

  logic         [         N_PROFILES-1:0] reset_pending_q;
  logic         [$clog2(N_BUFFERS+1)-1:0] held_q;
  logic                                   open_projected;
  chirp_order_t                           open_order;
  close_flags_t                           close_flags;
  fit_info_t                              open_fit;
  chirp_order_t                           head_order;
  close_flags_t                           head_flags;
  logic         [              REJ_W-1:0] head_close_causes;
  logic                                   head_condemned;
  logic                                   order_empty;
  logic                                   flags_empty;
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   order_full;
  logic                                   flags_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   unused_almost_full_1;
  logic                                   unused_almost_full_2;
  logic         [      CHIRP_COUNT_W-1:0] unused_count_1;
  logic         [      CHIRP_COUNT_W-1:0] unused_count_2;

  // A chirp is fitted only with a buffer of its own, taken at its open
  assign open_projected = !timing_est_open_dropped
                       && regs_est_basis_loaded[timing_est_open_rec.basis_bank]
                       && 32'(held_q) < N_BUFFERS;

  always_comb begin
    open_order                        = '0;
    open_order.written                = regs_est_basis_loaded[timing_est_open_rec.basis_bank];
    open_order.dropped                = timing_est_open_dropped;
    open_order.projected              = open_projected;
    open_order.entry                  = timing_est_open_entry;
    open_order.basis_bank             = timing_est_open_rec.basis_bank;
    open_order.profile                = timing_est_open_rec.profile;

    close_flags                       = '0;
    close_flags.misaligned            = timing_est_close_flags.misaligned;
    close_flags.ref_clip              = timing_est_close_flags.ref_clip;
    close_flags.long_flag             = timing_est_close_flags.long_flag[0];
    close_flags.short_flag            = timing_est_close_flags.short_flag[0];

    open_fit                          = '0;
    open_fit.frame                    = timing_est_open_rec.frame[11:0];
    open_fit.chirp                    = timing_est_open_rec.chirp[11:0];
    open_fit.profile                  = timing_est_open_rec.profile;
    open_fit.samples                  = timing_est_open_rec.samples;
    open_fit.order                    = timing_est_open_rec.order;
    open_fit.basis_bank               = timing_est_open_rec.basis_bank;
    open_fit.jump_limit               = timing_est_open_profile.jump_limit;
    open_fit.hold_limit               = timing_est_open_profile.hold_limit;
    open_fit.residual_limit           = timing_est_open_profile.residual_limit;
    open_fit.gate_limit               = timing_est_open_profile.gate_limit;
    open_fit.track_shift              = timing_est_open_profile.track_shift;
    open_fit.phase_scale              = timing_est_open_profile.phase_scale;
    open_fit.reset                    = reset_pending_q[timing_est_open_rec.profile];

    head_close_causes                 = '0;
    head_close_causes[REJ_SHORT]      = head_flags.short_flag;
    head_close_causes[REJ_LONG]       = head_flags.long_flag;
    head_close_causes[REJ_CLIP]       = head_flags.ref_clip;
    head_close_causes[REJ_MISALIGNED] = head_flags.misaligned;
  end

  assign head_condemned = head_close_causes != '0;

  // Both queues give up their head in the cycle of the reference end, so
  // they never wait for the sequencer
  hrs_fifo #(
      .DEPTH(CHIRP_DEPTH),
      .WIDTH($bits(chirp_order_t))
  ) u_order_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (timing_est_open),
      .fifo_push_data  (open_order),
      .fifo_full       (order_full),
      .fifo_almost_full(unused_almost_full_1),
      .fifo_pop        (ref_est_done && !order_empty),
      .fifo_pop_data   (head_order),
      .fifo_empty      (order_empty),
      .fifo_count      (unused_count_1)
  );

  hrs_fifo #(
      .DEPTH(CHIRP_DEPTH),
      .WIDTH($bits(close_flags_t))
  ) u_flags_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (timing_est_close),
      .fifo_push_data  (close_flags),
      .fifo_full       (flags_full),
      .fifo_almost_full(unused_almost_full_2),
      .fifo_pop        (ref_est_done && !flags_empty),
      .fifo_pop_data   (head_flags),
      .fifo_empty      (flags_empty),
      .fifo_count      (unused_count_2)
  );

  // ==========================================================================
  // Settings and seeds by chirp-buffer entry
  // ==========================================================================

  // An entry is opened again only after the chirp buffer has read the chirp,
  // which needs its fit, so both stay in place until the decision.
  hrs_coef_t                    seed_q         [CBUF_ENTRIES];
  fit_info_t                    settings_q     [CBUF_ENTRIES];
  logic      [CBUF_ENTRY_W-1:0] dec_seed_entry;
  fit_info_t                    head_fit;

  always_ff @(posedge clk) begin
    if (timing_est_open && !timing_est_open_dropped) begin
      seed_q[timing_est_open_entry]     <= timing_est_open_seed;
      settings_q[timing_est_open_entry] <= open_fit;
    end
  end

  // ==========================================================================
  // Host profile resets
  // ==========================================================================

  // A host reset is taken by the next chirp of the profile that opens with an
  // entry and a basis, so it acts in chirp order whatever the decisions'
  // timing. A reset in the cycle of such an open counts for later chirps.
  logic open_decided;

  assign open_decided = timing_est_open && !timing_est_open_dropped && open_order.written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_pending_q <= '0;
    end else begin
      for (int p = 0; p < N_PROFILES; p++) begin
        if (regs_est_profile_reset[p]) begin
          reset_pending_q[p] <= 1'b1;
        end else if (open_decided && timing_est_open_rec.profile == PROFILE_W'(p)) begin
          reset_pending_q[p] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Basis bank of each chirp whose reference is still arriving
  // ==========================================================================

  logic [  CHIRP_DEPTH-1:0] bank_queue_q;
  logic [  CHIRP_DEPTH-1:0] projected_queue_q;
  logic [CHIRP_COUNT_W-1:0] bank_count_q;
  logic [CHIRP_COUNT_W-1:0] bank_count_next;
  logic [  CHIRP_DEPTH-1:0] bank_queue_next;
  logic [  CHIRP_DEPTH-1:0] projected_queue_next;
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     bank_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bank_full = 32'(bank_count_q) == CHIRP_DEPTH;

  always_comb begin
    bank_queue_next      = bank_queue_q;
    projected_queue_next = projected_queue_q;
    bank_count_next      = bank_count_q;
    if (ref_est_done && bank_count_next != '0) begin
      bank_queue_next      = bank_queue_next >> 1;
      projected_queue_next = projected_queue_next >> 1;
      bank_count_next      = bank_count_next - 1'b1;
    end
    if (timing_est_open && 32'(bank_count_next) != CHIRP_DEPTH) begin
      bank_queue_next[CHIRP_INDEX_W'(bank_count_next)]      = open_order.basis_bank;
      projected_queue_next[CHIRP_INDEX_W'(bank_count_next)] = open_order.projected;
      bank_count_next                                       = bank_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_queue_q      <= '0;
      projected_queue_q <= '0;
      bank_count_q      <= '0;
    end else if (ref_est_done || timing_est_open) begin
      bank_queue_q      <= bank_queue_next;
      projected_queue_q <= projected_queue_next;
      bank_count_q      <= bank_count_next;
    end
  end

  // The two head entries as they will be in the next cycle, for the basis
  // read that the projection prepares one cycle ahead
  logic [1:0] bank_queue_early;
  logic [1:0] projected_queue_early;

  assign bank_queue_early      = ref_est_done || timing_est_open ? bank_queue_next[1:0]
                               : bank_queue_q[1:0];
  assign projected_queue_early = ref_est_done || timing_est_open ? projected_queue_next[1:0]
                               : projected_queue_q[1:0];

  // ==========================================================================
  // Triage at the reference end
  // ==========================================================================

  // Chirps with an entry and a basis wait for the sequencer in chirp order.
  // Each holds its own entry until its fit is sent, so four slots suffice.
  typedef struct packed {
    logic [CBUF_ENTRY_W-1:0] entry;
    logic [REJ_W-1:0]        close_causes;
    logic [15:0]             jumps;
    logic                    fitted;
    logic                    buffer;
    logic [15:0]             dropped;
  } decision_t;

  logic      [              N_PROFILES-1:0][15:0] dropped_count_q;
  decision_t                                      triage_decision;
  decision_t                                      head_decision;
  logic                                           triage_decide;
  logic                                           triage_unfitted;
  logic                                           triage_leave;
  logic                                           triage_drop;
  logic                                           decision_empty;
  logic                                           dec_queue_pop;
  logic                                           proj_fill_buffer;
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           decision_full;
  logic      [$clog2(DECISION_DEPTH+1)-1:0]       decision_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           unused_almost_full_3;

  assign triage_decide   = ref_est_done && head_order.written && !head_order.dropped;
  assign triage_unfitted = ref_est_done && !head_order.written && !head_order.dropped;
  assign triage_leave    = ref_est_done && (head_order.dropped || !head_order.written);
  assign triage_drop     = ref_est_done && head_order.projected && head_condemned;

  always_comb begin
    triage_decision                        = '0;
    triage_decision.entry                  = head_order.entry;
    triage_decision.close_causes           = head_close_causes;
    triage_decision.close_causes[REJ_BUSY] = !head_order.projected;
    triage_decision.jumps                  = ref_est_jumps;
    triage_decision.fitted                 = head_order.projected && !head_condemned;
    triage_decision.buffer                 = proj_fill_buffer;
    triage_decision.dropped                = dropped_count_q[head_order.profile];
  end

  // Chirps with a basis dropped since the profile's last chirp that entered
  // the decision queue, which adds them to its hold count
  logic triage_dropped;

  assign triage_dropped = ref_est_done && head_order.dropped && head_order.written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_count_q <= '0;
    end else if (triage_dropped && dropped_count_q[head_order.profile] != '1) begin
      dropped_count_q[head_order.profile] <= dropped_count_q[head_order.profile] + 16'd1;
    end else if (triage_decide) begin
      dropped_count_q[head_order.profile] <= '0;
    end
  end

  hrs_fifo #(
      .DEPTH(DECISION_DEPTH),
      .WIDTH($bits(decision_t))
  ) u_decision_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (triage_decide),
      .fifo_push_data  (triage_decision),
      .fifo_full       (decision_full),
      .fifo_almost_full(unused_almost_full_3),
      .fifo_pop        (dec_queue_pop),
      .fifo_pop_data   (head_decision),
      .fifo_empty      (decision_empty),
      .fifo_count      (decision_count)
  );

  assign head_fit = settings_q[head_decision.entry];

  // Buffers held by projected chirps, from open to release
  logic dec_proj_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (timing_est_open || triage_drop || dec_proj_release) begin
      held_q <= held_q + $bits(held_q)'(timing_est_open && open_projected) -
          $bits(held_q)'(triage_drop) - $bits(held_q)'(dec_proj_release);
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================

  logic                              proj_basis_rd_en;
  logic                              proj_basis_rd_bank;
  logic                              proj_basis_early_en;
  logic                              proj_basis_early_bank;
  logic        [LOG2_NMAX-1:0]       proj_basis_early_addr;
  logic signed [          7:0][17:0] tables_proj_basis;
  logic                              coef_matrix_rd_en;
  logic                              coef_matrix_rd_bank;
  logic        [          6:0]       coef_matrix_rd_addr;
  logic        [         17:0]       tables_coef_matrix;

  hrs_est_tables #(
      .LOG2_NMAX(LOG2_NMAX)
  ) u_tables (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_basis_en       (regs_basis_en),
      .regs_basis_we       (regs_basis_we),
      .regs_basis_matrix   (regs_basis_matrix),
      .regs_basis_bank     (regs_basis_bank),
      .regs_basis_addr     (regs_basis_addr),
      .regs_basis_wdata    (regs_basis_wdata),
      .est_regs_basis_rdata(est_regs_basis_rdata),
      .proj_basis_rd_en    (proj_basis_rd_en),
      .proj_basis_rd_bank  (proj_basis_rd_bank),
      .proj_basis_early_en (proj_basis_early_en),
      .proj_basis_early_bank(proj_basis_early_bank),
      .proj_basis_early_addr(proj_basis_early_addr),
      .tables_proj_basis   (tables_proj_basis),
      .coef_matrix_rd_en   (coef_matrix_rd_en),
      .coef_matrix_rd_bank (coef_matrix_rd_bank),
      .coef_matrix_rd_addr (coef_matrix_rd_addr),
      .tables_coef_matrix  (tables_coef_matrix)
  );

  // ==========================================================================
  // Projection
  // ==========================================================================

  logic        [ 1:0] proj_dec_closed;
  logic               dec_proj_read_buffer;
  logic        [ 3:0] dec_proj_read_row;
  logic signed [63:0] proj_dec_read_value;
  logic               dec_proj_release_buffer;

  hrs_est_project #(
      .LOG2_NMAX(LOG2_NMAX)
  ) u_project (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ref_est_valid            (ref_est_valid),
      .ref_est_index            (ref_est_index[LOG2_NMAX-1:0]),
      .ref_est_residual         (ref_est_residual),
      .ref_est_done             (ref_est_done),
      .ref_est_early_valid      (ref_est_early_valid),
      .ref_est_early_index      (ref_est_early_index[LOG2_NMAX-1:0]),
      .ref_est_early_done       (ref_est_early_done),
      .queue_proj_bank          (bank_queue_q[0]),
      .queue_proj_bank_next     (bank_queue_q[1]),
      .queue_proj_projected     (projected_queue_q[0]),
      .queue_proj_projected_next(projected_queue_q[1]),
      .queue_proj_discard       (head_condemned),
      .queue_proj_bank_early    (bank_queue_early),
      .queue_proj_projected_early(projected_queue_early),
      .proj_basis_rd_en         (proj_basis_rd_en),
      .proj_basis_rd_bank       (proj_basis_rd_bank),
      .proj_basis_early_en      (proj_basis_early_en),
      .proj_basis_early_bank    (proj_basis_early_bank),
      .proj_basis_early_addr    (proj_basis_early_addr),
      .tables_proj_basis        (tables_proj_basis),
      .proj_dec_closed          (proj_dec_closed),
      .dec_proj_read_buffer     (dec_proj_read_buffer),
      .dec_proj_read_row        (dec_proj_read_row),
      .proj_dec_read_value      (proj_dec_read_value),
      .dec_proj_release         (dec_proj_release),
      .dec_proj_release_buffer  (dec_proj_release_buffer),
      .proj_fill_buffer         (proj_fill_buffer)
  );

  // ==========================================================================
  // Decision and coefficients
  // ==========================================================================

  logic                      dec_coef_start;
  logic         [ 2:0]       dec_coef_order;
  logic                      dec_coef_bank;
  logic signed  [31:0]       dec_coef_scale;
  logic signed  [ 6:0][31:0] dec_coef_applied;
  logic                      coef_dec_done;
  hrs_coef_t                 coef_dec_value;
  logic                      dec_err_valid;
  hrs_err_rec_t              dec_err;
  logic                      dec_done;
  logic                      dec_done_basis_bank;
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      dec_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  hrs_est_decide u_decide (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .proj_dec_closed         (proj_dec_closed),
      .dec_proj_read_buffer    (dec_proj_read_buffer),
      .dec_proj_read_row       (dec_proj_read_row),
      .proj_dec_read_value     (proj_dec_read_value),
      .dec_proj_release        (dec_proj_release),
      .dec_proj_release_buffer (dec_proj_release_buffer),
      .queue_dec_valid         (!decision_empty),
      .queue_dec_entry         (head_decision.entry),
      .queue_dec_fitted        (head_decision.fitted),
      .queue_dec_buffer        (head_decision.buffer),
      .queue_dec_jumps         (head_decision.jumps),
      .queue_dec_close_causes  (head_decision.close_causes),
      .queue_dec_frame         (head_fit.frame),
      .queue_dec_chirp         (head_fit.chirp),
      .queue_dec_profile       (head_fit.profile),
      .queue_dec_samples       (head_fit.samples),
      .queue_dec_order         (head_fit.order),
      .queue_dec_jump_limit    (head_fit.jump_limit),
      .queue_dec_hold_limit    (head_fit.hold_limit),
      .queue_dec_residual_limit(head_fit.residual_limit),
      .queue_dec_gate_limit    (head_fit.gate_limit),
      .queue_dec_track_shift   (head_fit.track_shift),
      .queue_dec_phase_scale   (head_fit.phase_scale),
      .queue_dec_basis_bank    (head_fit.basis_bank),
      .queue_dec_reset         (head_fit.reset),
      .queue_dec_dropped       (head_decision.dropped),
      .dec_queue_pop           (dec_queue_pop),
      .triage_dec_unfitted     (triage_unfitted),
      .triage_dec_entry        (head_order.entry),
      .dec_seed_entry          (dec_seed_entry),
      .seed_dec_coef           (seed_q[dec_seed_entry]),
      .dec_coef_start          (dec_coef_start),
      .dec_coef_order          (dec_coef_order),
      .dec_coef_bank           (dec_coef_bank),
      .dec_coef_scale          (dec_coef_scale),
      .dec_coef_applied        (dec_coef_applied),
      .coef_dec_done           (coef_dec_done),
      .coef_dec_value          (coef_dec_value),
      .est_cbuf_fit_valid      (est_cbuf_fit_valid),
      .est_cbuf_fit_entry      (est_cbuf_fit_entry),
      .est_cbuf_fit            (est_cbuf_fit),
      .est_cbuf_coef           (est_cbuf_coef),
      .dec_err_valid           (dec_err_valid),
      .dec_err                 (dec_err),
      .dec_fit_reject          (est_regs_fit_reject),
      .dec_fit_accept          (est_regs_fit_accept),
      .dec_irq_stale           (est_regs_irq_stale),
      .dec_done                (dec_done),
      .dec_done_basis_bank     (dec_done_basis_bank),
      .dec_busy                (dec_busy)
  );

  hrs_est_coef u_coef (
      .clk                (clk),
      .rst_n              (rst_n),
      .dec_coef_start     (dec_coef_start),
      .dec_coef_order     (dec_coef_order),
      .dec_coef_bank      (dec_coef_bank),
      .dec_coef_scale     (dec_coef_scale),
      .dec_coef_applied   (dec_coef_applied),
      .coef_matrix_rd_en  (coef_matrix_rd_en),
      .coef_matrix_rd_bank(coef_matrix_rd_bank),
      .coef_matrix_rd_addr(coef_matrix_rd_addr),
      .tables_coef_matrix (tables_coef_matrix),
      .coef_dec_done      (coef_dec_done),
      .coef_dec_value     (coef_dec_value)
  );

  // ==========================================================================
  // Basis banks in use, from open to the end of the decision
  // ==========================================================================

  // A dropped chirp or one without a basis leaves at its triage, any other
  // when the sequencer sends its fit, so two chirps can leave in one cycle.
  logic [1:0][FLIGHT_W-1:0] flight_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_flight
    logic enter;
    logic leave_triage;
    logic leave_decided;

    assign enter         = timing_est_open && timing_est_open_rec.basis_bank == bank[0];
    assign leave_triage  = triage_leave && head_order.basis_bank == bank[0];
    assign leave_decided = dec_done && dec_done_basis_bank == bank[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flight_q[bank] <= '0;
      end else if (enter || leave_triage || leave_decided) begin
        flight_q[bank] <= flight_q[bank] + FLIGHT_W'(enter)
                        - FLIGHT_W'(leave_triage) - FLIGHT_W'(leave_decided);
      end
    end

    assign est_regs_basis_busy[bank] = flight_q[bank] != '0;
  end

  // ==========================================================================
  // Error records
  // ==========================================================================

  logic                              record_empty;
  logic                              record_full;
  logic                              record_pop;
  logic                              record_room;
  logic                              unused_almost_full_4;
  logic [$clog2(RECORD_DEPTH+1)-1:0] unused_count_4;

  // A full queue keeps a record in the cycle in which the register file
  // takes its oldest one, as every other record queue of the block does
  assign record_pop  = regs_est_err_ready && !record_empty;
  assign record_room = !record_full || record_pop;

  hrs_fifo #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH($bits(hrs_err_rec_t))
  ) u_records (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (dec_err_valid && record_room),
      .fifo_push_data  (dec_err),
      .fifo_full       (record_full),
      .fifo_almost_full(unused_almost_full_4),
      .fifo_pop        (record_pop),
      .fifo_pop_data   (est_regs_err),
      .fifo_empty      (record_empty),
      .fifo_count      (unused_count_4)
  );

  // A record that finds no room is lost and reported as a log overflow, as
  // the register file does for its own log
  assign est_regs_err_valid = !record_empty;
  assign est_regs_err_lost  = dec_err_valid && !record_room;

endmodule
