// ----------------------------------------------------------------------------
// hrs_estimator_checker.sv : estimator assertions
// ----------------------------------------------------------------------------

module hrs_estimator_checker
  import hrs_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               timing_est_open,
    input logic                               timing_est_open_dropped,
    input logic [CBUF_ENTRY_W-1:0]            timing_est_open_entry,
    input logic                               timing_est_close,
    input logic                               ref_est_done,
    input logic                               dec_busy,
    input logic                               dec_done,
    input logic [             1:0]            proj_dec_closed,
    input logic                               proj_fill_buffer,
    input logic [             1:0][8:0][31:0] acc_low,
    input logic [             1:0][8:0][31:0] acc_high,
    input logic [             1:0][8:0]       acc_carry,
    input logic                               est_cbuf_fit_valid,
    input logic [CBUF_ENTRY_W-1:0]            est_cbuf_fit_entry,
    input logic                               regs_basis_en,
    input logic                               regs_basis_we,
    input logic                               regs_basis_bank,
    input logic [             1:0]            est_regs_basis_busy,
    input logic [             1:0]            tables_bank_written,
    input logic                               proj_basis_rd_en,
    input logic                               proj_basis_rd_bank,
    input logic                               dec_basis_written,
    input logic                               est_regs_fit_accept,
    input logic                               est_regs_fit_reject,
    input logic                               est_regs_irq_stale,
    input logic                               info_full,
    input logic                               flags_full,
    input logic                               record_full,
    input logic                               dec_err_valid
);

  // Decision of order 7 with the residual RMS, datasheet cycle budget
  localparam int DECIDE_LIMIT = 220;
  localparam int N_ACC = 9;
  localparam int ENERGY = 8;

  // ==========================================================================
  // Decision time
  // ==========================================================================

  int busy_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= 0;
    end else begin
      busy_cycles <= dec_busy ? busy_cycles + 1 : 0;
    end
  end

  decide_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_busy |-> busy_cycles < DECIDE_LIMIT)
  else $error("%m: decision busy for more than %0d cycles", DECIDE_LIMIT);

  // ==========================================================================
  // Accumulator range
  // ==========================================================================

  // 2,048 products of |r| <= 2^31 and |p| <= 2^17 stay within 2^59, and
  // 2,048 squares of 24-bit levels within 2^57. A wrapped accumulator leaves
  // these ranges.
  logic out_of_range;

  always_comb begin
    out_of_range = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < N_ACC; k++) begin
        logic signed [63:0] value;
        value = {acc_high[b][k] + 32'(acc_carry[b][k]), acc_low[b][k]};
        if (k == ENERGY) begin
          if (value < 0 || value > 64'sh0200_0000_0000_0000) out_of_range = 1'b1;
        end else if (value > 64'sh0800_0000_0000_0000 || value < -64'sh0800_0000_0000_0000) begin
          out_of_range = 1'b1;
        end
      end
    end
  end

  acc_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_range)
  else $error("%m: accumulator outside its range");

  // ==========================================================================
  // One fit per closed chirp
  // ==========================================================================

  int opened;
  int closed;
  int ended;
  int decided;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened  <= 0;
      closed  <= 0;
      ended   <= 0;
      decided <= 0;
    end else begin
      opened  <= opened + int'(timing_est_open);
      closed  <= closed + int'(timing_est_close);
      ended   <= ended + int'(ref_est_done);
      decided <= decided + int'(dec_done);
    end
  end

  decision_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_done |-> decided < ended
                   && decided < closed && decided < opened)
  else
    $error(
        "%m: decision %0d without its chirp (%0d opened, %0d closed, %0d ended)",
        decided,
        opened,
        closed,
        ended
    );

  // A chirp's reference starts in the other buffer, which must be free
  buffer_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) ref_est_done |->
                   !proj_dec_closed[!proj_fill_buffer])
  else $error("%m: reference starts in a buffer still waiting for its decision");

  // ==========================================================================
  // One E for each chirp-buffer chirp
  // ==========================================================================

  logic [CBUF_ENTRIES-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      for (int e = 0; e < CBUF_ENTRIES; e++) begin
        if (timing_est_open && !timing_est_open_dropped
            && timing_est_open_entry == CBUF_ENTRY_W'(e)) begin
          written_q[e] <= 1'b0;
        end else if (est_cbuf_fit_valid && est_cbuf_fit_entry == CBUF_ENTRY_W'(e)) begin
          written_q[e] <= 1'b1;
        end
      end
    end
  end

  fit_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) est_cbuf_fit_valid |->
                   !written_q[est_cbuf_fit_entry])
  else $error("%m: second fit for chirp-buffer entry %0d", est_cbuf_fit_entry);

  // ==========================================================================
  // Tables and queues
  // ==========================================================================

  table_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_basis_en && regs_basis_we |->
                   !est_regs_basis_busy[regs_basis_bank])
  else $error("%m: host write to basis bank %0d in use", regs_basis_bank);

  // RAM contents are not reset, so a bank is read only once written
  basis_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) proj_basis_rd_en |->
                   tables_bank_written[proj_basis_rd_bank])
  else $error("%m: projection read of basis bank %0d never written", proj_basis_rd_bank);

  // A chirp without a basis touches no counter and logs nothing
  no_basis_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_done && !dec_basis_written |->
                   !est_regs_fit_accept && !est_regs_fit_reject && !est_regs_irq_stale
                   && !dec_err_valid ##1 !dec_err_valid)
  else $error("%m: decision without a basis reached a counter or the error log");

  queue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(timing_est_open && info_full) && !(timing_est_close && flags_full))
  else $error("%m: chirp queue overflow");

  record_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_err_valid && record_full))
  else $error("%m: error record lost");

endmodule

bind hrs_estimator hrs_estimator_checker estimator_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .timing_est_open        (timing_est_open),
    .timing_est_open_dropped(timing_est_open_dropped),
    .timing_est_open_entry  (timing_est_open_entry),
    .timing_est_close       (timing_est_close),
    .ref_est_done           (ref_est_done),
    .dec_busy               (dec_busy),
    .dec_done               (dec_done),
    .proj_dec_closed        (proj_dec_closed),
    .proj_fill_buffer       (proj_fill_buffer),
    .acc_low                (u_project.acc_low_q),
    .acc_high               (u_project.acc_high_q),
    .acc_carry              (u_project.acc_carry_q),
    .est_cbuf_fit_valid     (est_cbuf_fit_valid),
    .est_cbuf_fit_entry     (est_cbuf_fit_entry),
    .regs_basis_en          (regs_basis_en),
    .regs_basis_we          (regs_basis_we),
    .regs_basis_bank        (regs_basis_bank),
    .est_regs_basis_busy    (est_regs_basis_busy),
    .tables_bank_written    (tables_bank_written),
    .proj_basis_rd_en       (proj_basis_rd_en),
    .proj_basis_rd_bank     (proj_basis_rd_bank),
    .dec_basis_written      (u_decide.basis_written_q),
    .est_regs_fit_accept    (est_regs_fit_accept),
    .est_regs_fit_reject    (est_regs_fit_reject),
    .est_regs_irq_stale     (est_regs_irq_stale),
    .info_full              (info_full),
    .flags_full             (flags_full),
    .record_full            (record_full),
    .dec_err_valid          (dec_err_valid)
);
