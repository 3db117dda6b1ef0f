// ----------------------------------------------------------------------------
// hrs_frame_regs_checker.sv : frame APB protocol, queues and window banks
// ----------------------------------------------------------------------------

module hrs_frame_regs_checker
  import hrs_frame_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               apb_psel,
    input logic                               apb_penable,
    input logic                               apb_pwrite,
    input logic [FP_APB_ADDR_W-1:0]           apb_paddr,
    input logic [FP_APB_DATA_W-1:0]           apb_pwdata,
    input logic [              3:0]           apb_pstrb,
    input logic [FP_APB_DATA_W-1:0]           apb_prdata,
    input logic                               apb_pready,
    input logic                               apb_pslverr,
    input logic                               irq,
    input logic [       N_FIRQ-1:0]           irq_status,
    input logic [       N_FIRQ-1:0]           irq_enable,
    input logic                               out_of_reset,
    input logic [FP_APB_DATA_W-1:0]           setup_wdata,
    input logic [FP_APB_ADDR_W-1:0]           setup_addr,
    input logic                               setup_write,
    input logic                               setup_strb_full,
    input logic                               job_push,
    input logic                               job_regs_pop,
    input logic                               job_full,
    input logic [              2:0]           job_count,
    input logic                               regs_job_valid,
    input logic                               regs_job_flush,
    input logic [              2:0]           flush_count,
    input logic                               job_regs_cpl_valid,
    input logic                               cpl_empty,
    input logic [              2:0]           cpl_count,
    input logic                               cpl_lost,
    input logic                               err_empty,
    input logic [              4:0]           err_count,
    input logic                               win_write,
    input logic                               win_bank,
    input logic [              1:0]           job_regs_win_claim,
    input logic [    MAX_SLOTS-1:0][TX_W-1:0] staged_slot_tx,
    input logic [    MAX_SLOTS-1:0][TX_W-1:0] push_slot_tx
);

  localparam logic [FP_APB_ADDR_W-1:0] JOB_PUSH_OFFSET = 'h070;
  localparam logic [FP_APB_ADDR_W-1:0] CPL_POP_OFFSET = 'h090;
  localparam logic [FP_APB_ADDR_W-1:0] ERR_POP_OFFSET = 'h0A8;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_SLOTS0_OFFSET = 'h074;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_SLOTS1_OFFSET = 'h078;
  localparam logic [MAX_SLOTS-1:0][TX_W-1:0] SLOT_TX_IDENTITY = 48'hBA98_7654_3210;

  // The first edge of the simulation is not checked, because flops behind
  // a reset synchronizer that starts low see no reset edge before it
  logic clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  logic access_done;
  logic access_write;

  assign access_done  = apb_psel && apb_penable && apb_pready;
  assign access_write = access_done && apb_pwrite;

  // ==========================================================================
  // APB
  // ==========================================================================

  ready_low_in_reset_a :
  assert property (@(posedge clk) clocked && !rst_n |-> !apb_pready && !irq)
  else $error("%m: pready or irq high in reset");

  no_access_in_reset_a :
  assert property (@(posedge clk) access_done |-> out_of_reset)
  else $error("%m: access completed before the block left reset");

  slverr_only_at_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("%m: pslverr outside the last access cycle");

  rdata_only_on_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_psel && !apb_pwrite) |-> apb_prdata == '0)
  else $error("%m: read data driven outside a read");

  master_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ))
  else $error("%m: access changed while waiting");

  setup_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pwrite |-> setup_wdata == apb_pwdata)
  else $error("%m: access phase write data differs from the setup-phase copy");

  setup_control_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pready |-> setup_addr == apb_paddr &&
      setup_write == apb_pwrite && setup_strb_full == (apb_pstrb == 4'hF))
  else $error("%m: access decoded from a stale copy of the address or control");

  irq_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("%m: irq disagrees with status and enable");

  // ==========================================================================
  // Slot table
  // ==========================================================================

  slots_reset_a :
  assert property (@(posedge clk) clocked && !rst_n |-> staged_slot_tx == SLOT_TX_IDENTITY)
  else $error("%m: slot table %h in reset", staged_slot_tx);

  slots_written_only_a :
  assert property (@(posedge clk) disable iff (!rst_n) clocked && $changed(
      staged_slot_tx
  ) |-> $past(
      access_write && !apb_pslverr &&
      (apb_paddr == JOB_SLOTS0_OFFSET || apb_paddr == JOB_SLOTS1_OFFSET)
  ))
  else $error("%m: slot table changed without a write of JOB_SLOTS0 or JOB_SLOTS1");

  slots_pushed_a :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> push_slot_tx == staged_slot_tx)
  else $error("%m: pushed job does not carry the staged slot table");

  // ==========================================================================
  // Queues
  // ==========================================================================

  queue_bounds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_count <= 3'(JOB_QUEUE_DEPTH) && cpl_count <= 3'(CPL_QUEUE_DEPTH) &&
      err_count <= 5'(FP_LOG_DEPTH))
  else $error("%m: queue over its depth");

  job_push_refused_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == JOB_PUSH_OFFSET && job_full && !job_regs_pop
      |-> apb_pslverr && !job_push)
  else $error("%m: job push to a full queue not refused");

  job_push_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == JOB_PUSH_OFFSET && apb_pstrb == 4'hF &&
      (!job_full || job_regs_pop) |-> !apb_pslverr && job_push)
  else $error("%m: job push with room refused");

  job_push_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> access_write && !apb_pslverr && apb_paddr == JOB_PUSH_OFFSET)
  else $error("%m: job pushed without a write of JOB_PUSH");

  job_pop_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) job_regs_pop |-> regs_job_valid)
  else $error("%m: pop of an empty job queue");

  flush_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_count <= job_count && regs_job_flush == (flush_count != '0))
  else $error("%m: %0d jobs to flush with %0d queued", flush_count, job_count);

  cpl_pop_refused_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == CPL_POP_OFFSET && cpl_empty |-> apb_pslverr)
  else $error("%m: pop of an empty completion queue not refused");

  err_pop_refused_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == ERR_POP_OFFSET && err_empty |-> apb_pslverr)
  else $error("%m: pop of an empty error log not refused");

  cpl_lost_rule_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_lost == (job_regs_cpl_valid && cpl_count == 3'(CPL_QUEUE_DEPTH) &&
      !(access_write && !apb_pslverr && apb_paddr == CPL_POP_OFFSET)))
  else $error("%m: completion lost or kept against the queue rule");

  // ==========================================================================
  // Window banks
  // ==========================================================================

  window_write_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) win_write |-> !job_regs_win_claim[win_bank])
  else $error("%m: window write to bank %0d in use", win_bank);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  localparam logic [FP_APB_ADDR_W-1:0] WIN_DATA_OFFSET = 'h104;
  localparam logic [FP_APB_ADDR_W-1:0] IRQ_STATUS_OFFSET = 'h014;

  job_queue_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) job_full);

  job_push_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == JOB_PUSH_OFFSET && apb_pslverr);

  job_push_at_pop_c :
  cover property (@(posedge clk) disable iff (!rst_n) job_push && job_regs_pop && job_full);

  cpl_queue_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_count == 3'(CPL_QUEUE_DEPTH));

  cpl_lost_c :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_lost);

  log_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) err_count == 5'(FP_LOG_DEPTH));

  flush_c :
  cover property (@(posedge clk) disable iff (!rst_n) regs_job_flush);

  window_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == WIN_DATA_OFFSET && apb_pslverr);

  irq_rise_c :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  irq_clear_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == IRQ_STATUS_OFFSET && (apb_pwdata[N_FIRQ-1:0] & irq_status) != '0);

endmodule

bind hrs_frame_regs hrs_frame_regs_checker regs_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_paddr         (apb_paddr),
    .apb_pwdata        (apb_pwdata),
    .apb_pstrb         (apb_pstrb),
    .apb_prdata        (apb_prdata),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr),
    .irq               (irq),
    .irq_status        (irq_status_q),
    .irq_enable        (irq_enable_q),
    .out_of_reset      (out_of_reset_q),
    .setup_wdata       (setup_wdata_q),
    .setup_addr        (setup_addr_q),
    .setup_write       (setup_write_q),
    .setup_strb_full   (setup_strb_full_q),
    .job_push          (job_push),
    .job_regs_pop      (job_regs_pop),
    .job_full          (job_full),
    .job_count         (job_count),
    .regs_job_valid    (regs_job_valid),
    .regs_job_flush    (regs_job_flush),
    .flush_count       (flush_count_q),
    .job_regs_cpl_valid(job_regs_cpl_valid),
    .cpl_empty         (cpl_empty),
    .cpl_count         (cpl_count),
    .cpl_lost          (cpl_lost),
    .err_empty         (err_empty),
    .err_count         (err_count),
    .win_write         (win_write),
    .win_bank          (win_bank_q),
    .job_regs_win_claim(job_regs_win_claim),
    .staged_slot_tx    (staged_q.slot_tx),
    .push_slot_tx      (push_data.slot_tx)
);
