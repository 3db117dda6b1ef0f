// ----------------------------------------------------------------------------
// hrs_regs_checker.sv : APB protocol and register file assertions
// ----------------------------------------------------------------------------

module hrs_regs_checker
  import hrs_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  irq,
    input logic [     N_IRQ-1:0] irq_status,
    input logic [     N_IRQ-1:0] irq_enable,
    input logic                  win_read_start,
    input logic                  regs_win_en,
    input logic                  regs_win_we,
    input logic                  regs_win_bank,
    input logic [           1:0] cbuf_regs_window_busy,
    input logic                  timing_regs_err_valid,
    input logic                  regs_timing_err_ready,
    input logic                  dma_regs_err_valid,
    input logic                  regs_dma_err_ready,
    input logic                  est_regs_err_valid,
    input logic                  regs_est_err_ready,
    input logic [           2:0] desc_count,
    input logic [           2:0] cpl_count,
    input logic [           4:0] err_count
);

  // ==========================================================================
  // APB
  // ==========================================================================

  // The first edge of the simulation is not checked. A reset synchronizer
  // that starts at zero gives the flops behind it no reset edge, so they
  // keep their start values until that clock edge.
  logic clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  ready_low_in_reset_a :
  assert property (@(posedge clk) clocked && !rst_n |-> !apb_pready && !irq)
  else $error("%m: pready or irq high in reset");

  slverr_only_at_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("%m: pslverr outside the last access cycle");

  rdata_only_on_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_psel && !apb_pwrite) |-> apb_prdata == '0)
  else $error("%m: read data driven while no read is selected");

  // The master must hold the access until it completes
  master_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable &&
      $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ))
  else $error("%m: access changed while waiting");

  table_read_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_read_start |-> !apb_pready ##1 apb_pready)
  else $error("%m: table read without exactly one wait state");

  // ==========================================================================
  // Window table and interrupt
  // ==========================================================================

  window_write_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_win_en && regs_win_we |-> !cbuf_regs_window_busy[regs_win_bank])
  else $error("%m: window write to a bank in use");

  irq_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("%m: irq disagrees with status and enable");

  // ==========================================================================
  // Error sources and queues
  // ==========================================================================

  one_record_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        timing_regs_err_valid && regs_timing_err_ready,
        dma_regs_err_valid && regs_dma_err_ready,
        est_regs_err_valid && regs_est_err_ready
      }
  ))
  else $error("%m: more than one error record taken in a cycle");

  timing_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_regs_err_valid |-> !regs_dma_err_ready && !regs_est_err_ready)
  else $error("%m: another source ahead of chirp timing");

  queue_bounds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_count <= 3'd4 && cpl_count <= 3'd4 && err_count <= 5'd16)
  else $error("%m: queue over its depth");

endmodule

bind hrs_regs hrs_regs_checker regs_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .apb_prdata           (apb_prdata),
    .irq                  (irq),
    .irq_status           (irq_status_q),
    .irq_enable           (irq_enable_q),
    .win_read_start       (win_read_start),
    .regs_win_en          (regs_win_en),
    .regs_win_we          (regs_win_we),
    .regs_win_bank        (regs_win_bank),
    .cbuf_regs_window_busy(cbuf_regs_window_busy),
    .timing_regs_err_valid(timing_regs_err_valid),
    .regs_timing_err_ready(regs_timing_err_ready),
    .dma_regs_err_valid   (dma_regs_err_valid),
    .regs_dma_err_ready   (regs_dma_err_ready),
    .est_regs_err_valid   (est_regs_err_valid),
    .regs_est_err_ready   (regs_est_err_ready),
    .desc_count           (desc_count),
    .cpl_count            (cpl_count),
    .err_count            (err_count)
);
