// ----------------------------------------------------------------------------
// hrs_frame_regs_log.sv : frame job queue, completion queue and error log
// ----------------------------------------------------------------------------

module hrs_frame_regs_log
  import hrs_frame_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // Job queue
    input  logic                     log_job_push,
    input  hrs_job_t                 log_job_data,
    input  logic                     job_regs_pop,
    output logic                     regs_job_valid,
    output hrs_job_t                 regs_job_head,
    output logic                     log_job_full,
    output logic               [2:0] log_job_count,
    // Completion queue
    input  logic                     job_regs_cpl_valid,
    input  hrs_job_cpl_t             job_regs_cpl,
    input  logic                     log_cpl_pop,
    output hrs_job_cpl_t             log_cpl_head,
    output logic                     log_cpl_empty,
    output logic               [2:0] log_cpl_count,
    output logic                     log_cpl_lost,
    // Error records
    input  logic                     job_regs_err_valid,
    input  hrs_frame_err_rec_t       job_regs_err,
    input  logic                     fetch_regs_err_valid,
    input  hrs_frame_err_rec_t       fetch_regs_err,
    input  logic                     write_regs_err_valid,
    input  hrs_frame_err_rec_t       write_regs_err,
    // Error log
    input  logic                     log_err_pop,
    output hrs_frame_err_rec_t       log_err_head,
    output logic                     log_err_empty,
    output logic               [4:0] log_err_count,
    output logic                     log_err_written,
    output logic               [2:0] log_err_lost
);

  localparam int SOURCES = 4;
  localparam int LOG_PTR_W = $clog2(FP_LOG_DEPTH);
  localparam int LOG_COUNT_W = $clog2(FP_LOG_DEPTH + 1);
  localparam int FREE_W = LOG_COUNT_W + 1;

  logic unused_almost_full_job;
  logic unused_almost_full_cpl;

  // ==========================================================================
  // Job queue
  // ==========================================================================

  logic job_empty;

  hrs_fifo #(
      .DEPTH(JOB_QUEUE_DEPTH),
      .WIDTH($bits(hrs_job_t))
  ) job_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (log_job_push),
      .fifo_push_data  (log_job_data),
      .fifo_full       (log_job_full),
      .fifo_almost_full(unused_almost_full_job),
      .fifo_pop        (job_regs_pop),
      .fifo_pop_data   (regs_job_head),
      .fifo_empty      (job_empty),
      .fifo_count      (log_job_count)
  );

  assign regs_job_valid = !job_empty;

  // ==========================================================================
  // Completion queue
  // ==========================================================================

  logic cpl_full;
  logic cpl_pop;
  logic cpl_push;

  // A record that finds the queue full is kept when the host pops in the
  // same cycle
  assign cpl_pop      = log_cpl_pop && !log_cpl_empty;
  assign cpl_push     = job_regs_cpl_valid && (!cpl_full || cpl_pop);
  assign log_cpl_lost = job_regs_cpl_valid && cpl_full && !cpl_pop;

  hrs_fifo #(
      .DEPTH(CPL_QUEUE_DEPTH),
      .WIDTH($bits(hrs_job_cpl_t))
  ) cpl_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (cpl_push),
      .fifo_push_data  (job_regs_cpl),
      .fifo_full       (cpl_full),
      .fifo_almost_full(unused_almost_full_cpl),
      .fifo_pop        (cpl_pop),
      .fifo_pop_data   (log_cpl_head),
      .fifo_empty      (log_cpl_empty),
      .fifo_count      (log_cpl_count)
  );

  // ==========================================================================
  // Records of the cycle
  // ==========================================================================

  // A lost completion is logged in the next cycle, first, because its loss
  // depends on a CPL_POP decoded in the same cycle
  logic                             cpl_ovf_q;
  hrs_frame_err_rec_t               cpl_ovf_rec_q;
  hrs_frame_err_rec_t [SOURCES-1:0] record;
  logic               [SOURCES-1:0] record_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_ovf_q     <= 1'b0;
      cpl_ovf_rec_q <= '0;
    end else begin
      cpl_ovf_q <= log_cpl_lost;
      if (log_cpl_lost) begin
        cpl_ovf_rec_q.code   <= FERR_CPL_OVF;
        cpl_ovf_rec_q.job    <= job_regs_cpl.id;
        cpl_ovf_rec_q.detail <= job_regs_cpl.frame;
      end
    end
  end

  assign record = {write_regs_err, fetch_regs_err, job_regs_err, cpl_ovf_rec_q};
  assign record_valid = {write_regs_err_valid, fetch_regs_err_valid, job_regs_err_valid, cpl_ovf_q};

  // ==========================================================================
  // Error log
  // ==========================================================================

  // Sixteen entries in flops, up to four written per cycle in source order
  logic [$bits(hrs_frame_err_rec_t)-1:0]                log_mem    [FP_LOG_DEPTH];
  logic [                 LOG_PTR_W-1:0]                wr_ptr_q;
  logic [                 LOG_PTR_W-1:0]                rd_ptr_q;
  logic [               LOG_COUNT_W-1:0]                count_q;
  logic                                                 err_pop;
  logic [                    FREE_W-1:0]                free_slots;
  logic [                   SOURCES-1:0]                fits;
  logic [                   SOURCES-1:0]                on_head;
  logic [                   SOURCES-1:0]                accept;
  logic [                   SOURCES-1:0][LOG_PTR_W-1:0] slot;
  logic [                           2:0]                written;
  logic [                           2:0]                arrived;
  logic [              FP_LOG_DEPTH-1:0]                entry_fill;
  logic [              FP_LOG_DEPTH-1:0]                park_fill;

  // The pop comes from the APB access phase and arrives last. Its extra
  // slot is always the head entry, so the slots are found from the free
  // ones without it, and the pop reaches only the counts and one flag.
  assign err_pop    = log_err_pop && count_q != '0;
  assign free_slots = FREE_W'(FP_LOG_DEPTH) - FREE_W'(count_q);

  always_comb begin
    arrived = '0;
    for (int source = 0; source < SOURCES; source++) begin
      fits[source]    = record_valid[source] && FREE_W'(arrived) < free_slots;
      on_head[source] = record_valid[source] && FREE_W'(arrived) == free_slots;
      slot[source]    = wr_ptr_q + LOG_PTR_W'(arrived);
      arrived         = arrived + 3'(record_valid[source]);
    end
  end

  assign accept = fits | (err_pop ? on_head : '0);

  always_comb begin
    written = '0;
    for (int source = 0; source < SOURCES; source++) begin
      written = written + 3'(accept[source]);
    end
  end

  // Head record parking
  //
  // A record that lands on the head is taken into the park register in any
  // case, and written to the head entry one cycle later when the pop freed
  // it. That entry is then the newest of a full log, which no record and no
  // read reaches in the cycle of the write, so the delay is not seen at the
  // ports. The pop would otherwise enable the write of a whole entry.
  hrs_frame_err_rec_t                 head_record;
  hrs_frame_err_rec_t                 park_record_q;
  logic                               park_write_q;
  logic               [LOG_PTR_W-1:0] park_slot_q;

  always_comb begin
    head_record = record[0];
    for (int source = 0; source < SOURCES; source++) begin
      if (on_head[source]) begin
        head_record = record[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (on_head != '0) begin
      park_record_q <= head_record;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_write_q <= 1'b0;
      park_slot_q  <= '0;
    end else begin
      park_write_q <= err_pop && on_head != '0;
      if (on_head != '0) begin
        park_slot_q <= rd_ptr_q;
      end
    end
  end

  // Entry writes
  hrs_frame_err_rec_t [FP_LOG_DEPTH-1:0] entry_record;

  always_comb begin
    for (int entry = 0; entry < FP_LOG_DEPTH; entry++) begin
      entry_fill[entry]   = 1'b0;
      park_fill[entry]    = park_write_q && park_slot_q == LOG_PTR_W'(entry);
      entry_record[entry] = park_record_q;
      for (int source = 0; source < SOURCES; source++) begin
        if (slot[source] == LOG_PTR_W'(entry) && fits[source]) begin
          entry_fill[entry]   = 1'b1;
          entry_record[entry] = record[source];
        end
      end
    end
  end

  for (genvar entry = 0; entry < FP_LOG_DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (entry_fill[entry] || park_fill[entry]) begin
        log_mem[entry] <= entry_record[entry];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + LOG_PTR_W'(written);
      rd_ptr_q <= rd_ptr_q + LOG_PTR_W'(err_pop);
      count_q  <= count_q + LOG_COUNT_W'(written) - LOG_COUNT_W'(err_pop);
    end
  end

  assign log_err_head    = log_mem[rd_ptr_q];
  assign log_err_empty   = count_q == '0;
  assign log_err_count   = count_q;
  assign log_err_written = written != '0;
  assign log_err_lost    = arrived - written;

endmodule
