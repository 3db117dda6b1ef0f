// ----------------------------------------------------------------------------
// hrs_regs_log.sv : descriptor, completion and error-log queues
// ----------------------------------------------------------------------------

module hrs_regs_log
  import hrs_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // Descriptor queue
    input  logic                  log_desc_push,
    input  hrs_desc_t             log_desc_data,
    input  logic                  timing_desc_take,
    output logic                  regs_desc_empty,
    output hrs_desc_t             regs_desc_head,
    output logic                  log_desc_full,
    output logic            [2:0] log_desc_count,
    // Completion queue
    input  logic                  dma_regs_cpl_valid,
    input  hrs_completion_t       dma_regs_cpl,
    input  logic                  log_cpl_pop,
    output hrs_completion_t       log_cpl_head,
    output logic                  log_cpl_empty,
    output logic            [2:0] log_cpl_count,
    output logic                  log_cpl_lost,
    // Error sources
    input  logic                  timing_regs_err_valid,
    input  hrs_err_rec_t          timing_regs_err,
    output logic                  regs_timing_err_ready,
    input  logic                  timing_regs_err_lost,
    input  logic                  dma_regs_err_valid,
    input  hrs_err_rec_t          dma_regs_err,
    output logic                  regs_dma_err_ready,
    input  logic                  est_regs_err_valid,
    input  hrs_err_rec_t          est_regs_err,
    output logic                  regs_est_err_ready,
    // Error log
    input  logic                  log_err_pop,
    input  logic                  log_ovf_clear,
    output hrs_err_rec_t          log_err_head,
    output logic                  log_err_empty,
    output logic            [4:0] log_err_count,
    output logic                  log_err_overflow,
    output logic                  log_err_written,
    output logic                  log_err_lost
);

  logic unused_almost_full_1;
  logic unused_almost_full_2;
  logic unused_almost_full_3;

  localparam int DESC_DEPTH = 4;
  localparam int CPL_DEPTH = 4;
  localparam int ERR_DEPTH = 16;

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================

  logic desc_pop;

  assign desc_pop = timing_desc_take && !regs_desc_empty;

  hrs_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH($bits(hrs_desc_t))
  ) desc_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (log_desc_push),
      .fifo_push_data  (log_desc_data),
      .fifo_full       (log_desc_full),
      .fifo_almost_full(unused_almost_full_1),
      .fifo_pop        (desc_pop),
      .fifo_pop_data   (regs_desc_head),
      .fifo_empty      (regs_desc_empty),
      .fifo_count      (log_desc_count)
  );

  // ==========================================================================
  // Completion queue
  // ==========================================================================

  logic cpl_push;
  logic cpl_full;
  logic cpl_pop;

  // A completion that finds the queue full is kept when the host pops in
  // the same cycle
  assign cpl_pop      = log_cpl_pop && !log_cpl_empty;
  assign cpl_push     = dma_regs_cpl_valid && (!cpl_full || cpl_pop);
  assign log_cpl_lost = dma_regs_cpl_valid && cpl_full && !cpl_pop;

  hrs_fifo #(
      .DEPTH(CPL_DEPTH),
      .WIDTH($bits(hrs_completion_t))
  ) cpl_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (cpl_push),
      .fifo_push_data  (dma_regs_cpl),
      .fifo_full       (cpl_full),
      .fifo_almost_full(unused_almost_full_2),
      .fifo_pop        (cpl_pop),
      .fifo_pop_data   (log_cpl_head),
      .fifo_empty      (log_cpl_empty),
      .fifo_count      (log_cpl_count)
  );

  // ==========================================================================
  // Record arbitration
  // ==========================================================================

  // A lost completion is logged one cycle later, ahead of the units, so the
  // held record can never be overwritten by the next completion.
  logic                cpl_ovf_pending_q;
  logic         [31:0] cpl_ovf_frame_q;
  hrs_err_rec_t        cpl_ovf_record;
  hrs_err_rec_t        record;
  logic                record_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_ovf_pending_q <= 1'b0;
      cpl_ovf_frame_q   <= '0;
    end else begin
      cpl_ovf_pending_q <= log_cpl_lost;
      if (log_cpl_lost) begin
        cpl_ovf_frame_q <= dma_regs_cpl.frame;
      end
    end
  end

  always_comb begin
    cpl_ovf_record        = '0;
    cpl_ovf_record.code   = ERR_CPL_OVF;
    cpl_ovf_record.frame  = cpl_ovf_frame_q[11:0];
    cpl_ovf_record.detail = cpl_ovf_frame_q;
  end

  assign regs_timing_err_ready = !cpl_ovf_pending_q;
  assign regs_dma_err_ready = !cpl_ovf_pending_q && !timing_regs_err_valid;
  assign regs_est_err_ready = !cpl_ovf_pending_q && !timing_regs_err_valid && !dma_regs_err_valid;

  always_comb begin
    record_valid = 1'b1;
    if (cpl_ovf_pending_q) begin
      record = cpl_ovf_record;
    end else if (timing_regs_err_valid) begin
      record = timing_regs_err;
    end else if (dma_regs_err_valid) begin
      record = dma_regs_err;
    end else begin
      record       = est_regs_err;
      record_valid = est_regs_err_valid;
    end
  end

  // ==========================================================================
  // Error log
  // ==========================================================================

  logic err_full;
  logic err_push;
  logic err_pop;

  assign err_pop         = log_err_pop && !log_err_empty;
  assign err_push        = record_valid && (!err_full || err_pop);
  assign log_err_written = err_push;
  assign log_err_lost    = record_valid && err_full && !err_pop;

  hrs_fifo #(
      .DEPTH(ERR_DEPTH),
      .WIDTH($bits(hrs_err_rec_t))
  ) err_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (err_push),
      .fifo_push_data  (record),
      .fifo_full       (err_full),
      .fifo_almost_full(unused_almost_full_3),
      .fifo_pop        (err_pop),
      .fifo_pop_data   (log_err_head),
      .fifo_empty      (log_err_empty),
      .fifo_count      (log_err_count)
  );

  // A loss in the cycle of the clearing write leaves the flag set. Records
  // lost in chirp timing's own queue set it too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_err_overflow <= 1'b0;
    end else if (log_err_lost || timing_regs_err_lost) begin
      log_err_overflow <= 1'b1;
    end else if (log_ovf_clear) begin
      log_err_overflow <= 1'b0;
    end
  end

endmodule
