// ----------------------------------------------------------------------------
// hrs_regs_log_formal.sv : descriptor, completion and error-log queue proofs
// ----------------------------------------------------------------------------

module hrs_regs_log_formal
  import hrs_pkg::*;
#(
    // Bits of each entry compared when the followed entry leaves
    parameter logic [$bits(hrs_desc_t)-1:0] DESC_MASK = '1,
    parameter logic [$bits(hrs_completion_t)-1:0] CPL_MASK = '1,
    parameter logic [$bits(hrs_err_rec_t)-1:0] ERR_MASK = '1
) (
    input logic            clk,
    // Every input is free
    input logic            log_desc_push,
    input hrs_desc_t       log_desc_data,
    input logic            timing_desc_take,
    input logic            dma_regs_cpl_valid,
    input hrs_completion_t dma_regs_cpl,
    input logic            log_cpl_pop,
    input logic            timing_regs_err_valid,
    input hrs_err_rec_t    timing_regs_err,
    input logic            timing_regs_err_lost,
    input logic            dma_regs_err_valid,
    input hrs_err_rec_t    dma_regs_err,
    input logic            est_regs_err_valid,
    input hrs_err_rec_t    est_regs_err,
    input logic            log_err_pop,
    input logic            log_ovf_clear,
    // Pick the followed entry of each queue
    input logic            track_desc,
    input logic            track_cpl,
    input logic            track_err
);

  localparam int DESC_DEPTH = 4;
  localparam int CPL_DEPTH = 4;
  localparam int ERR_DEPTH = 16;

  logic            rst_n;
  logic            regs_desc_empty;
  hrs_desc_t       regs_desc_head;
  logic            log_desc_full;
  logic      [2:0] log_desc_count;
  hrs_completion_t log_cpl_head;
  logic            log_cpl_empty;
  logic      [2:0] log_cpl_count;
  logic            log_cpl_lost;
  logic            regs_timing_err_ready;
  logic            regs_dma_err_ready;
  logic            regs_est_err_ready;
  hrs_err_rec_t    log_err_head;
  logic            log_err_empty;
  logic      [4:0] log_err_count;
  logic            log_err_overflow;
  logic            log_err_written;
  logic            log_err_lost;

  hrs_regs_log dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .log_desc_push        (log_desc_push),
      .log_desc_data        (log_desc_data),
      .timing_desc_take     (timing_desc_take),
      .regs_desc_empty      (regs_desc_empty),
      .regs_desc_head       (regs_desc_head),
      .log_desc_full        (log_desc_full),
      .log_desc_count       (log_desc_count),
      .dma_regs_cpl_valid   (dma_regs_cpl_valid),
      .dma_regs_cpl         (dma_regs_cpl),
      .log_cpl_pop          (log_cpl_pop),
      .log_cpl_head         (log_cpl_head),
      .log_cpl_empty        (log_cpl_empty),
      .log_cpl_count        (log_cpl_count),
      .log_cpl_lost         (log_cpl_lost),
      .timing_regs_err_valid(timing_regs_err_valid),
      .timing_regs_err      (timing_regs_err),
      .regs_timing_err_ready(regs_timing_err_ready),
      .timing_regs_err_lost (timing_regs_err_lost),
      .dma_regs_err_valid   (dma_regs_err_valid),
      .dma_regs_err         (dma_regs_err),
      .regs_dma_err_ready   (regs_dma_err_ready),
      .est_regs_err_valid   (est_regs_err_valid),
      .est_regs_err         (est_regs_err),
      .regs_est_err_ready   (regs_est_err_ready),
      .log_err_pop          (log_err_pop),
      .log_ovf_clear        (log_ovf_clear),
      .log_err_head         (log_err_head),
      .log_err_empty        (log_err_empty),
      .log_err_count        (log_err_count),
      .log_err_overflow     (log_err_overflow),
      .log_err_written      (log_err_written),
      .log_err_lost         (log_err_lost)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ==========================================================================
  // Queue levels as the datasheet states them
  // ==========================================================================

  // A pop that finds the queue empty changes nothing, and a push that finds
  // it full is taken only in the cycle of a pop (Harar-RSP Interface
  // Datasheet, 6.8 and 7). The levels below
  // follow from the requests alone, never from the unit's own flags.
  logic [2:0] desc_level_q;
  logic [2:0] cpl_level_q;
  logic [4:0] err_level_q;
  logic       desc_push_ok;
  logic       desc_pop_ok;
  logic       cpl_push_ok;
  logic       cpl_pop_ok;
  logic       cpl_lost;

  assign desc_pop_ok  = timing_desc_take && desc_level_q != '0;
  assign desc_push_ok = log_desc_push && (desc_level_q != 3'(DESC_DEPTH) || desc_pop_ok);
  assign cpl_pop_ok   = log_cpl_pop && cpl_level_q != '0;
  assign cpl_push_ok  = dma_regs_cpl_valid && (cpl_level_q != 3'(CPL_DEPTH) || cpl_pop_ok);
  assign cpl_lost     = dma_regs_cpl_valid && !cpl_push_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_level_q <= '0;
      cpl_level_q  <= '0;
    end else begin
      desc_level_q <= desc_level_q + 3'(desc_push_ok) - 3'(desc_pop_ok);
      cpl_level_q  <= cpl_level_q + 3'(cpl_push_ok) - 3'(cpl_pop_ok);
    end
  end

  // ==========================================================================
  // Records as the datasheet orders them
  // ==========================================================================

  // A lost completion is logged in the next cycle as CPL_OVF, ahead of the
  // units, and the units follow in the order chirp timing, output DMA,
  // estimator. One record is taken per cycle.
  //
  // The overflow flag is also set by records lost in chirp timing's own
  // queue (Harar-RSP Interface Datasheet, 7). The datasheet does not order a
  // loss against a clearing write in the same cycle, so the design's order
  // is taken, in which the loss wins.
  logic                ovf_pending_q;
  logic         [31:0] ovf_frame_q;
  hrs_err_rec_t        record;
  logic                record_valid;
  logic                timing_taken;
  logic                dma_taken;
  logic                est_taken;
  logic                err_push_ok;
  logic                err_lost;
  logic                err_pop_ok;
  logic                overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_pending_q <= 1'b0;
      ovf_frame_q   <= '0;
    end else begin
      ovf_pending_q <= cpl_lost;
      if (cpl_lost) begin
        ovf_frame_q <= dma_regs_cpl.frame;
      end
    end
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

  assign err_pop_ok  = log_err_pop && err_level_q != '0;
  assign err_push_ok = record_valid && (err_level_q != 5'(ERR_DEPTH) || err_pop_ok);
  assign err_lost    = record_valid && !err_push_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_level_q <= '0;
      overflow_q  <= 1'b0;
    end else begin
      err_level_q <= err_level_q + 5'(err_push_ok) - 5'(err_pop_ok);
      if (err_lost || timing_regs_err_lost) begin
        overflow_q <= 1'b1;
      end else if (log_ovf_clear) begin
        overflow_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Followed entries
  // ==========================================================================

  // In each queue a free input picks one accepted entry. The wrapper keeps
  // its value and counts down the entries ahead of it as they leave; the
  // entry that leaves when the count is zero must be the kept one.
  logic            desc_armed_q;
  logic            desc_done_q;
  hrs_desc_t       desc_tracked_q;
  logic      [2:0] desc_ahead_q;
  logic            desc_tracked_pop;
  logic            cpl_armed_q;
  logic            cpl_done_q;
  hrs_completion_t cpl_tracked_q;
  logic      [2:0] cpl_ahead_q;
  logic            cpl_tracked_pop;
  logic            err_armed_q;
  logic            err_done_q;
  hrs_err_rec_t    err_tracked_q;
  logic      [4:0] err_ahead_q;
  logic            err_tracked_pop;

  assign desc_tracked_pop = desc_armed_q && desc_pop_ok && desc_ahead_q == '0;
  assign cpl_tracked_pop  = cpl_armed_q && cpl_pop_ok && cpl_ahead_q == '0;
  assign err_tracked_pop  = err_armed_q && err_pop_ok && err_ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_armed_q <= 1'b0;
      desc_done_q  <= 1'b0;
      desc_ahead_q <= '0;
    end else if (!desc_armed_q && !desc_done_q) begin
      if (desc_push_ok && track_desc) begin
        desc_armed_q <= 1'b1;
        desc_ahead_q <= desc_level_q - 3'(desc_pop_ok);
      end
    end else if (desc_armed_q && desc_pop_ok) begin
      if (desc_ahead_q == '0) begin
        desc_armed_q <= 1'b0;
        desc_done_q  <= 1'b1;
      end else begin
        desc_ahead_q <= desc_ahead_q - 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!desc_armed_q && !desc_done_q && desc_push_ok && track_desc) begin
      desc_tracked_q <= log_desc_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_armed_q <= 1'b0;
      cpl_done_q  <= 1'b0;
      cpl_ahead_q <= '0;
    end else if (!cpl_armed_q && !cpl_done_q) begin
      if (cpl_push_ok && track_cpl) begin
        cpl_armed_q <= 1'b1;
        cpl_ahead_q <= cpl_level_q - 3'(cpl_pop_ok);
      end
    end else if (cpl_armed_q && cpl_pop_ok) begin
      if (cpl_ahead_q == '0) begin
        cpl_armed_q <= 1'b0;
        cpl_done_q  <= 1'b1;
      end else begin
        cpl_ahead_q <= cpl_ahead_q - 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!cpl_armed_q && !cpl_done_q && cpl_push_ok && track_cpl) begin
      cpl_tracked_q <= dma_regs_cpl;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_armed_q <= 1'b0;
      err_done_q  <= 1'b0;
      err_ahead_q <= '0;
    end else if (!err_armed_q && !err_done_q) begin
      if (err_push_ok && track_err) begin
        err_armed_q <= 1'b1;
        err_ahead_q <= err_level_q - 5'(err_pop_ok);
      end
    end else if (err_armed_q && err_pop_ok) begin
      if (err_ahead_q == '0) begin
        err_armed_q <= 1'b0;
        err_done_q  <= 1'b1;
      end else begin
        err_ahead_q <= err_ahead_q - 5'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!err_armed_q && !err_done_q && err_push_ok && track_err) begin
      err_tracked_q <= record;
    end
  end

  // ==========================================================================
  // Head history
  // ==========================================================================

  logic            desc_held_q;
  logic            cpl_held_q;
  logic            err_held_q;
  hrs_desc_t       desc_head_q;
  hrs_completion_t cpl_head_q;
  hrs_err_rec_t    err_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_held_q <= 1'b0;
      cpl_held_q  <= 1'b0;
      err_held_q  <= 1'b0;
    end else begin
      desc_held_q <= desc_level_q != '0 && !timing_desc_take;
      cpl_held_q  <= cpl_level_q != '0 && !log_cpl_pop;
      err_held_q  <= err_level_q != '0 && !log_err_pop;
    end
  end

  always_ff @(posedge clk) begin
    desc_head_q <= regs_desc_head;
    cpl_head_q  <= log_cpl_head;
    err_head_q  <= log_err_head;
  end

  // ==========================================================================
  // Queue storage
  // ==========================================================================

  // White-box lemmas on the storage of the three hrs_fifo instances: the
  // pointers agree with the count, the flags with the count, and the
  // followed entry sits the entries ahead of it past the read pointer.
  // They are proved like every other property, and they make the order
  // proofs below inductive.
  logic      [1:0] desc_rd;
  logic      [1:0] desc_wr;
  logic      [1:0] cpl_rd;
  logic      [1:0] cpl_wr;
  logic      [3:0] err_rd;
  logic      [3:0] err_wr;
  hrs_desc_t       desc_followed;
  hrs_completion_t cpl_followed;
  hrs_err_rec_t    err_followed;

  assign desc_rd       = dut.desc_queue.g_flops.rd_ptr_q;
  assign desc_wr       = dut.desc_queue.wr_ptr_q;
  assign cpl_rd        = dut.cpl_queue.g_flops.rd_ptr_q;
  assign cpl_wr        = dut.cpl_queue.wr_ptr_q;
  assign err_rd        = dut.err_log.g_flops.rd_ptr_q;
  assign err_wr        = dut.err_log.wr_ptr_q;
  assign desc_followed = dut.desc_queue.g_flops.mem[desc_rd+2'(desc_ahead_q)];
  assign cpl_followed  = dut.cpl_queue.g_flops.mem[cpl_rd+2'(cpl_ahead_q)];
  assign err_followed  = dut.err_log.g_flops.mem[err_rd+4'(err_ahead_q)];

  log_lemma_desc_a :
  assert property (@(posedge clk) !rst_n
                   || (log_desc_count <= 3'(DESC_DEPTH)
                       && desc_wr == desc_rd + 2'(log_desc_count)
                       && !(desc_armed_q && desc_done_q)
                       && (!desc_armed_q
                           || (desc_followed & DESC_MASK) == (desc_tracked_q & DESC_MASK))));

  log_lemma_cpl_a :
  assert property (@(posedge clk) !rst_n
                   || (log_cpl_count <= 3'(CPL_DEPTH)
                       && cpl_wr == cpl_rd + 2'(log_cpl_count)
                       && dut.cpl_full == (log_cpl_count == 3'(CPL_DEPTH))
                       && !(cpl_armed_q && cpl_done_q)
                       && (!cpl_armed_q
                           || (cpl_followed & CPL_MASK) == (cpl_tracked_q & CPL_MASK))));

  log_lemma_err_a :
  assert property (@(posedge clk) !rst_n
                   || (log_err_count <= 5'(ERR_DEPTH)
                       && err_wr == err_rd + 4'(log_err_count)
                       && dut.err_full == (log_err_count == 5'(ERR_DEPTH))
                       && dut.cpl_ovf_pending_q == ovf_pending_q
                       && dut.cpl_ovf_frame_q == ovf_frame_q
                       && !(err_armed_q && err_done_q)
                       && (!err_armed_q
                           || (err_followed & ERR_MASK) == (err_tracked_q & ERR_MASK))));

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Descriptor queue
  log_desc_count_a :
  assert property (@(posedge clk) !rst_n || log_desc_count == desc_level_q);

  log_desc_full_a :
  assert property (@(posedge clk) !rst_n || log_desc_full == (desc_level_q == 3'(DESC_DEPTH)));

  log_desc_empty_a :
  assert property (@(posedge clk) !rst_n || regs_desc_empty == (desc_level_q == '0));

  log_desc_kept_a :
  assert property (@(posedge clk) !(rst_n && desc_armed_q) || desc_ahead_q < log_desc_count);

  log_desc_order_a :
  assert property (@(posedge clk) !(rst_n && desc_tracked_pop)
                   || (regs_desc_head & DESC_MASK) == (desc_tracked_q & DESC_MASK));

  log_desc_head_stable_a :
  assert property (@(posedge clk) !(rst_n && desc_held_q)
                   || (regs_desc_head & DESC_MASK) == (desc_head_q & DESC_MASK));

  // Completion queue
  log_cpl_count_a :
  assert property (@(posedge clk) !rst_n || log_cpl_count == cpl_level_q);

  log_cpl_empty_a :
  assert property (@(posedge clk) !rst_n || log_cpl_empty == (cpl_level_q == '0));

  log_cpl_lost_a :
  assert property (@(posedge clk) !rst_n || log_cpl_lost == cpl_lost);

  log_cpl_kept_a :
  assert property (@(posedge clk) !(rst_n && cpl_armed_q) || cpl_ahead_q < log_cpl_count);

  log_cpl_order_a :
  assert property (@(posedge clk) !(rst_n && cpl_tracked_pop)
                   || (log_cpl_head & CPL_MASK) == (cpl_tracked_q & CPL_MASK));

  log_cpl_head_stable_a :
  assert property (@(posedge clk) !(rst_n && cpl_held_q)
                   || (log_cpl_head & CPL_MASK) == (cpl_head_q & CPL_MASK));

  // Record sources
  log_err_ready_a :
  assert property (@(posedge clk) !rst_n
                   || ((timing_regs_err_valid && regs_timing_err_ready) == timing_taken
                       && (dma_regs_err_valid && regs_dma_err_ready) == dma_taken
                       && (est_regs_err_valid && regs_est_err_ready) == est_taken));

  // Error log
  log_err_count_a :
  assert property (@(posedge clk) !rst_n || log_err_count == err_level_q);

  log_err_empty_a :
  assert property (@(posedge clk) !rst_n || log_err_empty == (err_level_q == '0));

  log_err_written_a :
  assert property (@(posedge clk) !rst_n || (log_err_written == err_push_ok
                                             && log_err_lost == err_lost));

  log_err_overflow_a :
  assert property (@(posedge clk) !rst_n || log_err_overflow == overflow_q);

  log_err_kept_a :
  assert property (@(posedge clk) !(rst_n && err_armed_q) || err_ahead_q < log_err_count);

  log_err_order_a :
  assert property (@(posedge clk) !(rst_n && err_tracked_pop)
                   || (log_err_head & ERR_MASK) == (err_tracked_q & ERR_MASK));

  log_err_head_stable_a :
  assert property (@(posedge clk) !(rst_n && err_held_q)
                   || (log_err_head & ERR_MASK) == (err_head_q & ERR_MASK));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  log_desc_refused_c :
  cover property (@(posedge clk) rst_n && log_desc_push && desc_level_q == 3'(DESC_DEPTH));

  log_full_push_pop_c :
  cover property (@(posedge clk) rst_n && cpl_push_ok && cpl_pop_ok && err_push_ok && err_pop_ok
                  && cpl_level_q == 3'(CPL_DEPTH) && err_level_q == 5'(ERR_DEPTH));

  log_desc_order_c :
  cover property (@(posedge clk) rst_n && desc_tracked_pop && desc_level_q == 3'(DESC_DEPTH));

  log_cpl_ovf_c :
  cover property (@(posedge clk) rst_n && ovf_pending_q && err_push_ok && err_armed_q);

  log_err_lost_c :
  cover property (@(posedge clk) rst_n && err_lost && err_armed_q);

  log_timing_lost_c :
  cover property (@(posedge clk) rst_n && timing_regs_err_lost && log_ovf_clear && !err_lost
                  && err_level_q != '0);

endmodule
