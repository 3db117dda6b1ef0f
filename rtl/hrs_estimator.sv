// ----------------------------------------------------------------------------
// hrs_estimator.sv : polynomial fit of the reference residual phase
// ----------------------------------------------------------------------------

module hrs_estimator
  import hrs_pkg::*;
#(
    parameter int LOG2_NMAX = 11
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Chirp events from chirp timing
    input  logic                                timing_est_open,
    input  logic                                timing_est_open_dropped,
    input  logic             [CBUF_ENTRY_W-1:0] timing_est_open_entry,
    // verilator lint_off UNUSEDSIGNAL
    // The record and profile are shared types, of which only the fit
    // fields are read here.
    input  hrs_chirp_rec_t                      timing_est_open_rec,
    input  hrs_profile_t                        timing_est_open_profile,
    // verilator lint_on UNUSEDSIGNAL
    input  hrs_coef_t                           timing_est_open_seed,
    input  logic                                timing_est_close,
    input  hrs_chirp_flags_t                    timing_est_close_flags,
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
    // Register file
    input  logic             [  N_PROFILES-1:0] regs_est_profile_reset,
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
    output logic                                est_regs_fit_accept,
    output logic                                est_regs_fit_reject,
    output logic                                est_regs_irq_stale,
    // Chirp buffer
    output logic                                est_cbuf_fit_valid,
    output logic             [CBUF_ENTRY_W-1:0] est_cbuf_fit_entry,
    output hrs_fit_status_t                     est_cbuf_fit,
    output hrs_coef_t                           est_cbuf_coef
);

  localparam int QUEUE_DEPTH = 4;
  localparam int RECORD_DEPTH = 4;
  localparam int FLIGHT_W = 3;

  // Implausible samples still enter the fit with their coasted residual
  logic unused_implausible;
  assign unused_implausible = ref_est_implausible;

  // ==========================================================================
  // Chirps between open and decision
  // ==========================================================================

  typedef struct packed {
    logic                    dropped;
    logic [CBUF_ENTRY_W-1:0] entry;
    logic [11:0]             frame;
    logic [11:0]             chirp;
    logic [PROFILE_W-1:0]    profile;
    logic [SAMPLE_W-1:0]     samples;
    logic [2:0]              order;
    logic                    basis_bank;
    logic                    basis_written;
    logic [15:0]             jump_limit;
    logic [15:0]             hold_limit;
    logic [31:0]             residual_limit;
    logic [31:0]             gate_limit;
    logic [3:0]              track_shift;
    logic [31:0]             phase_scale;
    hrs_coef_t               seed;
  } chirp_info_t;

  chirp_info_t                                  open_info;
  logic             [                      1:0] tables_bank_written;
  chirp_info_t                                  head_info;
  hrs_chirp_flags_t                             head_flags;
  logic                                         info_empty;
  logic                                         flags_empty;
  logic                                         dec_queue_pop;
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         info_full;
  logic                                         flags_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         unused_almost_full_1;
  logic                                         unused_almost_full_2;
  logic             [$clog2(QUEUE_DEPTH+1)-1:0] unused_count_1;
  logic             [$clog2(QUEUE_DEPTH+1)-1:0] unused_count_2;

  always_comb begin
    open_info                = '0;
    open_info.dropped        = timing_est_open_dropped;
    open_info.entry          = timing_est_open_entry;
    open_info.frame          = timing_est_open_rec.frame[11:0];
    open_info.chirp          = timing_est_open_rec.chirp[11:0];
    open_info.profile        = timing_est_open_rec.profile;
    open_info.samples        = timing_est_open_rec.samples;
    open_info.order          = timing_est_open_rec.order;
    open_info.basis_bank     = timing_est_open_rec.basis_bank;
    open_info.basis_written  = tables_bank_written[timing_est_open_rec.basis_bank];
    open_info.jump_limit     = timing_est_open_profile.jump_limit;
    open_info.hold_limit     = timing_est_open_profile.hold_limit;
    open_info.residual_limit = timing_est_open_profile.residual_limit;
    open_info.gate_limit     = timing_est_open_profile.gate_limit;
    open_info.track_shift    = timing_est_open_profile.track_shift;
    open_info.phase_scale    = timing_est_open_profile.phase_scale;
    open_info.seed           = timing_est_open_seed;
  end

  hrs_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(chirp_info_t))
  ) u_info_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (timing_est_open),
      .fifo_push_data  (open_info),
      .fifo_full       (info_full),
      .fifo_almost_full(unused_almost_full_1),
      .fifo_pop        (dec_queue_pop),
      .fifo_pop_data   (head_info),
      .fifo_empty      (info_empty),
      .fifo_count      (unused_count_1)
  );

  hrs_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(hrs_chirp_flags_t))
  ) u_flags_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (timing_est_close),
      .fifo_push_data  (timing_est_close_flags),
      .fifo_full       (flags_full),
      .fifo_almost_full(unused_almost_full_2),
      .fifo_pop        (dec_queue_pop),
      .fifo_pop_data   (head_flags),
      .fifo_empty      (flags_empty),
      .fifo_count      (unused_count_2)
  );

  // ==========================================================================
  // Basis bank of each chirp whose reference is still arriving
  // ==========================================================================

  logic [          QUEUE_DEPTH-1:0] bank_queue_q;
  logic [          QUEUE_DEPTH-1:0] written_queue_q;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] bank_count_q;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] bank_count_next;
  logic [          QUEUE_DEPTH-1:0] bank_queue_next;
  logic [          QUEUE_DEPTH-1:0] written_queue_next;

  always_comb begin
    bank_queue_next    = bank_queue_q;
    written_queue_next = written_queue_q;
    bank_count_next    = bank_count_q;
    if (ref_est_done && bank_count_next != '0) begin
      bank_queue_next    = bank_queue_next >> 1;
      written_queue_next = written_queue_next >> 1;
      bank_count_next    = bank_count_next - 1'b1;
    end
    if (timing_est_open && 32'(bank_count_next) != QUEUE_DEPTH) begin
      bank_queue_next[bank_count_next[$clog2(QUEUE_DEPTH)-1:0]]    = open_info.basis_bank;
      written_queue_next[bank_count_next[$clog2(QUEUE_DEPTH)-1:0]] = open_info.basis_written;
      bank_count_next = bank_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_queue_q    <= '0;
      written_queue_q <= '0;
      bank_count_q    <= '0;
    end else if (ref_est_done || timing_est_open) begin
      bank_queue_q    <= bank_queue_next;
      written_queue_q <= written_queue_next;
      bank_count_q    <= bank_count_next;
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================

  logic                              proj_basis_rd_en;
  logic                              proj_basis_rd_bank;
  logic        [LOG2_NMAX-1:0]       proj_basis_rd_addr;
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
      .tables_bank_written (tables_bank_written),
      .proj_basis_rd_en    (proj_basis_rd_en),
      .proj_basis_rd_bank  (proj_basis_rd_bank),
      .proj_basis_rd_addr  (proj_basis_rd_addr),
      .tables_proj_basis   (tables_proj_basis),
      .coef_matrix_rd_en   (coef_matrix_rd_en),
      .coef_matrix_rd_bank (coef_matrix_rd_bank),
      .coef_matrix_rd_addr (coef_matrix_rd_addr),
      .tables_coef_matrix  (tables_coef_matrix)
  );

  // ==========================================================================
  // Projection
  // ==========================================================================

  logic        [ 1:0]       proj_dec_closed;
  logic        [ 1:0][15:0] proj_dec_jumps;
  logic                     dec_proj_read_buffer;
  logic        [ 3:0]       dec_proj_read_row;
  logic signed [63:0]       proj_dec_read_value;
  logic                     dec_proj_release;
  logic                     dec_proj_release_buffer;
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     proj_fill_buffer;
  /* verilator lint_on UNUSEDSIGNAL */

  hrs_est_project #(
      .LOG2_NMAX(LOG2_NMAX)
  ) u_project (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ref_est_valid          (ref_est_valid),
      .ref_est_index          (ref_est_index[LOG2_NMAX-1:0]),
      .ref_est_residual       (ref_est_residual),
      .ref_est_done           (ref_est_done),
      .ref_est_jumps          (ref_est_jumps),
      .queue_proj_bank        (bank_queue_q[0]),
      .queue_proj_bank_next   (bank_queue_q[1]),
      .queue_proj_written     (written_queue_q[0]),
      .queue_proj_written_next(written_queue_q[1]),
      .proj_basis_rd_en       (proj_basis_rd_en),
      .proj_basis_rd_bank     (proj_basis_rd_bank),
      .proj_basis_rd_addr     (proj_basis_rd_addr),
      .tables_proj_basis      (tables_proj_basis),
      .proj_dec_closed        (proj_dec_closed),
      .proj_dec_jumps         (proj_dec_jumps),
      .dec_proj_read_buffer   (dec_proj_read_buffer),
      .dec_proj_read_row      (dec_proj_read_row),
      .proj_dec_read_value    (proj_dec_read_value),
      .dec_proj_release       (dec_proj_release),
      .dec_proj_release_buffer(dec_proj_release_buffer),
      .proj_fill_buffer       (proj_fill_buffer)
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
      .proj_dec_jumps          (proj_dec_jumps),
      .dec_proj_read_buffer    (dec_proj_read_buffer),
      .dec_proj_read_row       (dec_proj_read_row),
      .proj_dec_read_value     (proj_dec_read_value),
      .dec_proj_release        (dec_proj_release),
      .dec_proj_release_buffer (dec_proj_release_buffer),
      .queue_dec_valid         (!info_empty && !flags_empty),
      .queue_dec_dropped       (head_info.dropped),
      .queue_dec_entry         (head_info.entry),
      .queue_dec_frame         (head_info.frame),
      .queue_dec_chirp         (head_info.chirp),
      .queue_dec_profile       (head_info.profile),
      .queue_dec_samples       (head_info.samples),
      .queue_dec_order         (head_info.order),
      .queue_dec_basis_bank    (head_info.basis_bank),
      .queue_dec_basis_written (head_info.basis_written),
      .queue_dec_jump_limit    (head_info.jump_limit),
      .queue_dec_hold_limit    (head_info.hold_limit),
      .queue_dec_residual_limit(head_info.residual_limit),
      .queue_dec_gate_limit    (head_info.gate_limit),
      .queue_dec_track_shift   (head_info.track_shift),
      .queue_dec_phase_scale   (head_info.phase_scale),
      .queue_dec_seed          (head_info.seed),
      .queue_dec_flags         (head_flags),
      .dec_queue_pop           (dec_queue_pop),
      .regs_est_profile_reset  (regs_est_profile_reset),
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

  logic [1:0][FLIGHT_W-1:0] flight_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_flight
    logic enter;
    logic leave;

    assign enter = timing_est_open && timing_est_open_rec.basis_bank == bank[0];
    assign leave = dec_done && dec_done_basis_bank == bank[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flight_q[bank] <= '0;
      end else if (enter != leave) begin
        flight_q[bank] <= enter ? flight_q[bank] + 1'b1 : flight_q[bank] - 1'b1;
      end
    end

    assign est_regs_basis_busy[bank] = flight_q[bank] != '0;
  end

  // ==========================================================================
  // Error records
  // ==========================================================================

  logic                              record_empty;
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              record_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              unused_almost_full_3;
  logic [$clog2(RECORD_DEPTH+1)-1:0] unused_count_3;

  hrs_fifo #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH($bits(hrs_err_rec_t))
  ) u_records (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (dec_err_valid),
      .fifo_push_data  (dec_err),
      .fifo_full       (record_full),
      .fifo_almost_full(unused_almost_full_3),
      .fifo_pop        (regs_est_err_ready && !record_empty),
      .fifo_pop_data   (est_regs_err),
      .fifo_empty      (record_empty),
      .fifo_count      (unused_count_3)
  );

  assign est_regs_err_valid = !record_empty;

endmodule
