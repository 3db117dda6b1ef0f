// ----------------------------------------------------------------------------
// hrs_regs_log_checker.sv : descriptor, completion and error-log assertions
// ----------------------------------------------------------------------------

module hrs_regs_log_checker
  import hrs_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            log_desc_push,
    input hrs_desc_t       log_desc_data,
    input logic            timing_desc_take,
    input logic            regs_desc_empty,
    input hrs_desc_t       regs_desc_head,
    input logic            log_desc_full,
    input logic      [2:0] log_desc_count,
    input logic            dma_regs_cpl_valid,
    input hrs_completion_t dma_regs_cpl,
    input logic            log_cpl_pop,
    input hrs_completion_t log_cpl_head,
    input logic            log_cpl_empty,
    input logic      [2:0] log_cpl_count,
    input logic            log_cpl_lost,
    input logic            timing_regs_err_valid,
    input hrs_err_rec_t    timing_regs_err,
    input logic            regs_timing_err_ready,
    input logic            timing_regs_err_lost,
    input logic            dma_regs_err_valid,
    input hrs_err_rec_t    dma_regs_err,
    input logic            regs_dma_err_ready,
    input logic            est_regs_err_valid,
    input hrs_err_rec_t    est_regs_err,
    input logic            regs_est_err_ready,
    input logic            log_err_pop,
    input logic            log_ovf_clear,
    input hrs_err_rec_t    log_err_head,
    input logic            log_err_empty,
    input logic      [4:0] log_err_count,
    input logic            log_err_overflow,
    input logic            log_err_written,
    input logic            log_err_lost
);

  localparam int DESC_DEPTH = 4;
  localparam int CPL_DEPTH = 4;
  localparam int ERR_DEPTH = 16;

  // ==========================================================================
  // Queues as the datasheet states them
  // ==========================================================================

  // A pop that finds its queue empty changes nothing. A push that finds its
  // queue full is taken only in the cycle of a pop. A lost completion is logged in the next cycle as CPL_OVF, ahead
  // of the units, which follow in the order chirp timing, output DMA,
  // estimator. Records lost in chirp timing's own queue set the overflow
  // flag too, and a loss wins over a clearing write in the same cycle.
  hrs_desc_t           desc_model     [$];
  hrs_completion_t     cpl_model      [$];
  hrs_err_rec_t        err_model      [$];
  int                  desc_size;
  int                  cpl_size;
  int                  err_size;
  hrs_desc_t           desc_head;
  hrs_completion_t     cpl_head;
  hrs_err_rec_t        err_head;
  logic                ovf_pending_q;
  logic         [31:0] ovf_frame_q;
  logic                overflow_q;
  hrs_err_rec_t        record;
  logic                record_valid;
  logic                timing_taken;
  logic                dma_taken;
  logic                est_taken;
  logic                cpl_lost;
  logic                desc_room;
  logic                cpl_room;
  logic                err_room;

  always_comb begin
    desc_size = desc_model.size();
    cpl_size  = cpl_model.size();
    err_size  = err_model.size();
    desc_head = desc_size != 0 ? desc_model[0] : '0;
    cpl_head  = cpl_size != 0 ? cpl_model[0] : '0;
    err_head  = err_size != 0 ? err_model[0] : '0;
    desc_room = desc_size != DESC_DEPTH || timing_desc_take;
    cpl_room  = cpl_size != CPL_DEPTH || log_cpl_pop;
    err_room  = err_size != ERR_DEPTH || log_err_pop;
    cpl_lost  = dma_regs_cpl_valid && !cpl_room;
  end

  always_comb begin
    record       = '0;
    record_valid = 1'b1;
    timing_taken = 1'b0;
    dma_taken    = 1'b0;
    est_taken    = 1'b0;
    if (ovf_pending_q) begin
      record.code   = ERR_CPL_OVF;
      record.frame  = ovf_frame_q[11:0];
      record.detail = ovf_frame_q;
    end else if (timing_regs_err_valid) begin
      record       = timing_regs_err;
      timing_taken = 1'b1;
    end else if (dma_regs_err_valid) begin
      record    = dma_regs_err;
      dma_taken = 1'b1;
    end else begin
      record       = est_regs_err;
      record_valid = est_regs_err_valid;
      est_taken    = est_regs_err_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_model.delete();
      cpl_model.delete();
      err_model.delete();
      ovf_pending_q <= 1'b0;
      ovf_frame_q   <= '0;
      overflow_q    <= 1'b0;
    end else begin
      // Room and content are judged before this cycle's pops
      if (timing_desc_take && desc_size != 0) begin
        void'(desc_model.pop_front());
      end
      if (log_desc_push && desc_room) begin
        desc_model.push_back(log_desc_data);
      end
      if (log_cpl_pop && cpl_size != 0) begin
        void'(cpl_model.pop_front());
      end
      if (dma_regs_cpl_valid && cpl_room) begin
        cpl_model.push_back(dma_regs_cpl);
      end
      if (log_err_pop && err_size != 0) begin
        void'(err_model.pop_front());
      end
      if (record_valid && err_room) begin
        err_model.push_back(record);
      end
      ovf_pending_q <= cpl_lost;
      if (cpl_lost) begin
        ovf_frame_q <= dma_regs_cpl.frame;
      end
      if ((record_valid && !err_room) || timing_regs_err_lost) begin
        overflow_q <= 1'b1;
      end else if (log_ovf_clear) begin
        overflow_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================

  desc_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(log_desc_count) == desc_size)
  else $error("%m: %0d descriptors counted, %0d held", log_desc_count, desc_size);

  desc_flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_desc_full == (desc_size == DESC_DEPTH) && regs_desc_empty == (desc_size == 0))
  else $error("%m: descriptor full or empty flag wrong with %0d held", desc_size);

  // The head is the oldest descriptor kept: order kept, none lost or doubled
  desc_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_size != 0 |-> regs_desc_head == desc_head)
  else $error("%m: descriptor head is not the oldest descriptor pushed");

  // ==========================================================================
  // Completion queue
  // ==========================================================================

  cpl_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(log_cpl_count) == cpl_size)
  else $error("%m: %0d completions counted, %0d held", log_cpl_count, cpl_size);

  cpl_flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_cpl_empty == (cpl_size == 0) && log_cpl_lost == cpl_lost)
  else $error("%m: completion empty or lost flag wrong with %0d held", cpl_size);

  cpl_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_size != 0 |-> log_cpl_head == cpl_head)
  else $error("%m: completion head is not the oldest completion pushed");

  // ==========================================================================
  // Error log
  // ==========================================================================

  err_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (timing_regs_err_valid && regs_timing_err_ready) == timing_taken &&
      (dma_regs_err_valid && regs_dma_err_ready) == dma_taken &&
      (est_regs_err_valid && regs_est_err_ready) == est_taken)
  else $error("%m: record taken out of the order CPL_OVF, timing, DMA, estimator");

  err_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(log_err_count) == err_size && log_err_empty == (err_size == 0))
  else $error("%m: %0d records counted, %0d held", log_err_count, err_size);

  err_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_err_written == (record_valid && err_room) && log_err_lost == (record_valid && !err_room))
  else $error("%m: record written or lost wrongly with %0d held", err_size);

  err_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) log_err_overflow == overflow_q)
  else $error("%m: overflow flag %0d, expected %0d", log_err_overflow, overflow_q);

  err_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_size != 0 |-> log_err_head == err_head)
  else $error("%m: log head is not the oldest record kept");

endmodule

bind hrs_regs_log hrs_regs_log_checker log_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .log_desc_push         (log_desc_push),
    .log_desc_data         (log_desc_data),
    .timing_desc_take      (timing_desc_take),
    .regs_desc_empty       (regs_desc_empty),
    .regs_desc_head        (regs_desc_head),
    .log_desc_full         (log_desc_full),
    .log_desc_count        (log_desc_count),
    .dma_regs_cpl_valid    (dma_regs_cpl_valid),
    .dma_regs_cpl          (dma_regs_cpl),
    .log_cpl_pop           (log_cpl_pop),
    .log_cpl_head          (log_cpl_head),
    .log_cpl_empty         (log_cpl_empty),
    .log_cpl_count         (log_cpl_count),
    .log_cpl_lost          (log_cpl_lost),
    .timing_regs_err_valid (timing_regs_err_valid),
    .timing_regs_err       (timing_regs_err),
    .regs_timing_err_ready (regs_timing_err_ready),
    .timing_regs_err_lost  (timing_regs_err_lost),
    .dma_regs_err_valid    (dma_regs_err_valid),
    .dma_regs_err          (dma_regs_err),
    .regs_dma_err_ready    (regs_dma_err_ready),
    .est_regs_err_valid    (est_regs_err_valid),
    .est_regs_err          (est_regs_err),
    .regs_est_err_ready    (regs_est_err_ready),
    .log_err_pop           (log_err_pop),
    .log_ovf_clear         (log_ovf_clear),
    .log_err_head          (log_err_head),
    .log_err_empty         (log_err_empty),
    .log_err_count         (log_err_count),
    .log_err_overflow      (log_err_overflow),
    .log_err_written       (log_err_written),
    .log_err_lost          (log_err_lost)
);
