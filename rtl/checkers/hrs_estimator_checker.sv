// ----------------------------------------------------------------------------
// hrs_estimator_checker.sv : estimator assertions
// ----------------------------------------------------------------------------

module hrs_estimator_checker
  import hrs_pkg::*;
#(
    parameter int CLOSE_TO_DONE = 33
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          timing_est_open,
    input logic                                          timing_est_open_dropped,
    input logic            [CBUF_ENTRY_W-1:0]            timing_est_open_entry,
    input logic                                          timing_est_close,
    input logic                                          ref_est_done,
    input logic                                          ref_est_valid,
    input logic            [     INDEX_W-1:0]            ref_est_index,
    input logic                                          ref_est_early_valid,
    input logic            [     INDEX_W-1:0]            ref_est_early_index,
    input logic                                          ref_est_early_done,
    input logic                                          dec_busy,
    input logic                                          dec_waiting,
    input logic                                          dec_queue_pop,
    input logic                                          triage_decide,
    input logic                                          triage_unfitted,
    input logic                                          triage_drop,
    input logic                                          decision_full,
    input logic            [             2:0]            decision_count,
    input logic            [             2:0]            unfitted_count,
    input logic            [             1:0]            held,
    input logic                                          open_projected,
    input logic            [            11:0]            dec_chirp,
    input logic            [            11:0]            open_chirp,
    input logic                                          open_bank,
    input logic            [             1:0]            proj_dec_closed,
    input logic                                          proj_add,
    input logic                                          proj_add_buffer,
    input logic                                          proj_close,
    input logic                                          proj_close_buffer,
    input logic                                          dec_proj_release,
    input logic                                          dec_proj_release_buffer,
    input logic            [             1:0][8:0][31:0] acc_low,
    input logic            [             1:0][8:0][31:0] acc_high,
    input logic            [             1:0][8:0]       acc_carry,
    input logic                                          est_cbuf_fit_valid,
    input logic            [CBUF_ENTRY_W-1:0]            est_cbuf_fit_entry,
    input hrs_fit_status_t                               est_cbuf_fit,
    input logic                                          regs_basis_en,
    input logic                                          regs_basis_we,
    input logic                                          regs_basis_matrix,
    input logic                                          regs_basis_bank,
    input logic            [             1:0]            est_regs_basis_busy,
    input logic            [             1:0]            regs_est_basis_loaded,
    input logic                                          proj_basis_rd_en,
    input logic                                          proj_basis_rd_bank,
    input logic                                          tables_write,
    input logic                                          tables_write_bank,
    input logic                                          tables_commit,
    input logic                                          tables_forward_basis,
    input logic                                          order_full,
    input logic                                          flags_full,
    input logic                                          bank_full,
    input logic                                          record_full,
    input logic                                          record_pop,
    input logic                                          dec_err_valid,
    input logic                                          est_regs_err_lost
);

  // Decision of order 7 with the residual RMS, datasheet cycle budget
  localparam int DECIDE_LIMIT = 220;
  // A fitted chirp leaves the queue one cycle after its reference completes
  // and its buffer closes five cycles later.
  localparam int CLOSE_WAIT_LIMIT = 6;
  localparam int N_ACC = 9;
  localparam int ENERGY = 8;
  localparam int HISTORY = 64;

  // ==========================================================================
  // Decision time
  // ==========================================================================

  int busy_cycles;
  int wait_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= 0;
      wait_cycles <= 0;
    end else begin
      busy_cycles <= dec_busy ? busy_cycles + 1 : 0;
      wait_cycles <= dec_waiting ? wait_cycles + 1 : 0;
    end
  end

  decide_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_busy |-> busy_cycles < DECIDE_LIMIT)
  else $error("%m: decision busy for more than %0d cycles", DECIDE_LIMIT);

  close_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_waiting |-> wait_cycles < CLOSE_WAIT_LIMIT)
  else $error("%m: sequencer waited %0d cycles for its buffer", wait_cycles);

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
  // Pairing of open, close and reference-complete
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
      decided <= decided + int'(dec_queue_pop);
    end
  end

  decision_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_queue_pop |-> decided < ended
                   && decided < closed && decided < opened)
  else
    $error(
        "%m: decision %0d without its chirp (%0d opened, %0d closed, %0d ended)",
        decided,
        opened,
        closed,
        ended
    );

  done_pairing_a :
  assert property (@(posedge clk) disable iff (!rst_n) ref_est_done |-> ended < closed)
  else $error("%m: reference complete without a closed chirp");

  // The queue bound assumes that a reference completes at most CLOSE_TO_DONE
  // cycles after its close. Close cycles are kept in a ring until then.
  longint cycle;
  longint close_cycle[HISTORY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (timing_est_close) close_cycle[closed%HISTORY] <= cycle;
    end
  end

  done_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) ref_est_done && ended < closed |->
                   cycle - close_cycle[ended%HISTORY] <= longint'(CLOSE_TO_DONE))
  else
    $error(
        "%m: reference complete %0d cycles after its close, more than %0d",
        cycle - close_cycle[ended%HISTORY],
        CLOSE_TO_DONE
    );

  // ==========================================================================
  // Decision queue bound
  // ==========================================================================

  // Chirps waiting for the sequencer or the output port, and the one in the
  // sequencer, each hold a chirp-buffer entry of their own
  int pending;

  assign pending = int'(decision_count) + int'(unfitted_count) + int'(dec_busy || dec_waiting);

  decision_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(triage_decide && decision_full))
  else $error("%m: decision queue overflow");

  entry_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= CBUF_ENTRIES)
  else $error("%m: %0d chirps with an entry pending, more than %0d", pending, CBUF_ENTRIES);

  buffer_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held) <= 2
                   && !(timing_est_open && open_projected && held == 2'd2))
  else $error("%m: more than two accumulator buffers held");

  // A chirp is dropped only with a buffer, and that buffer is held
  drop_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) triage_drop |-> held != '0)
  else $error("%m: buffer released that was not held");

  // Chirps with an entry and a basis are decided in the order they opened.
  // Each one's entry and chirp number are kept here from its open, and every
  // fit of the sequencer must go to the oldest of them, with that chirp's
  // settings.
  localparam int PAIR_DEPTH = 64;

  logic [CBUF_ENTRY_W-1:0] pair_entry_q[PAIR_DEPTH];
  logic [            11:0] pair_chirp_q[PAIR_DEPTH];
  int                      pair_in_q;
  int                      pair_out_q;
  logic                    seq_fit;

  assign seq_fit = est_cbuf_fit_valid && !est_cbuf_fit.reject_cause[REJ_NO_BASIS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_in_q  <= 0;
      pair_out_q <= 0;
    end else begin
      if (timing_est_open && !timing_est_open_dropped && regs_est_basis_loaded[open_bank]) begin
        pair_entry_q[pair_in_q%PAIR_DEPTH] <= timing_est_open_entry;
        pair_chirp_q[pair_in_q%PAIR_DEPTH] <= open_chirp;
        pair_in_q <= pair_in_q + 1;
      end
      if (seq_fit) pair_out_q <= pair_out_q + 1;
    end
  end

  fit_pairing_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fit |-> pair_out_q < pair_in_q
      && est_cbuf_fit_entry == pair_entry_q[pair_out_q%PAIR_DEPTH]
      && dec_chirp == pair_chirp_q[pair_out_q%PAIR_DEPTH])
  else
    $error(
        "%m: fit for entry %0d, chirp %0d, expected entry %0d, chirp %0d",
        est_cbuf_fit_entry,
        dec_chirp,
        pair_entry_q[pair_out_q%PAIR_DEPTH],
        pair_chirp_q[pair_out_q%PAIR_DEPTH]
    );

  // A triage takes the chirp that opened first and has not ended
  triage_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (triage_decide || triage_unfitted) |-> ended < opened)
  else $error("%m: triage without an open chirp");

  // ==========================================================================
  // Accumulator buffers
  // ==========================================================================

  logic add_closed;
  logic close_closed;

  assign add_closed = proj_add && proj_dec_closed[proj_add_buffer]
      && !(dec_proj_release && dec_proj_release_buffer == proj_add_buffer);
  assign close_closed = proj_close && proj_dec_closed[proj_close_buffer]
      && !(dec_proj_release && dec_proj_release_buffer == proj_close_buffer);

  buffer_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) !add_closed && !close_closed)
  else $error("%m: reference enters a buffer still waiting for its decision");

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

  // The seed of an entry is kept until its fit, so the entry must not open
  // again before then
  logic [CBUF_ENTRIES-1:0] entry_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_busy_q <= '0;
    end else begin
      for (int e = 0; e < CBUF_ENTRIES; e++) begin
        if (timing_est_open && !timing_est_open_dropped
            && timing_est_open_entry == CBUF_ENTRY_W'(e)) begin
          entry_busy_q[e] <= 1'b1;
        end else if (est_cbuf_fit_valid && est_cbuf_fit_entry == CBUF_ENTRY_W'(e)) begin
          entry_busy_q[e] <= 1'b0;
        end
      end
    end
  end

  seed_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) timing_est_open && !timing_est_open_dropped
                   |-> !entry_busy_q[timing_est_open_entry])
  else $error("%m: entry %0d opened again before its fit", timing_est_open_entry);

  // A chirp without a basis is SEED with NO_BASIS alone and zero figures
  no_basis_fit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_cbuf_fit_valid && est_cbuf_fit.reject_cause[REJ_NO_BASIS] |->
      est_cbuf_fit.decision == FIT_SEED && est_cbuf_fit.reject_cause == REJ_W'(9'h080)
      && est_cbuf_fit.fit_id == '0 && est_cbuf_fit.residual == '0 && est_cbuf_fit.rms == '0
      && est_cbuf_fit.hold_count == '0 && est_cbuf_fit.jumps == '0)
  else $error("%m: fit without a basis carries figures");

  // ==========================================================================
  // Tables and queues
  // ==========================================================================

  // The basis read is registered from the extractor's values of the next
  // cycle, which must be those that the next cycle brings
  logic               early_armed_q;
  logic               early_valid_q;
  logic               early_done_q;
  logic [INDEX_W-1:0] early_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_armed_q <= 1'b0;
    end else begin
      early_armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    early_valid_q <= ref_est_early_valid;
    early_done_q  <= ref_est_early_done;
    early_index_q <= ref_est_early_index;
  end

  early_a :
  assert property (@(posedge clk) disable iff (!rst_n) early_armed_q |->
                   ref_est_valid == early_valid_q && ref_est_done == early_done_q
                   && (!ref_est_valid || ref_est_index == early_index_q))
  else $error("%m: the extractor's early valid, index or done differ from the next cycle");

  table_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_basis_en && regs_basis_we |->
                   !est_regs_basis_busy[regs_basis_bank])
  else $error("%m: host write to basis bank %0d in use", regs_basis_bank);

  // RAM contents are not reset, so a bank is read only while loaded
  basis_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) proj_basis_rd_en |->
                   regs_est_basis_loaded[proj_basis_rd_bank])
  else $error("%m: projection read of basis bank %0d not loaded", proj_basis_rd_bank);

  // A host write lands one cycle after the port, when the bank must still be
  // free of the projection
  table_landing_a :
  assert property (@(posedge clk) disable iff (!rst_n) tables_write && proj_basis_rd_en |->
                   proj_basis_rd_bank != tables_write_bank)
  else $error("%m: host write lands in basis bank %0d under a projection read", tables_write_bank);

  // The basis RAM has one port. A host read in the cycle of a commit of the
  // same bank is served only for the committed sample, which the register
  // file never asks for, since a setup phase separates any two accesses.
  table_collision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_basis_en && !regs_basis_we && tables_commit && regs_basis_bank == tables_write_bank
      && !regs_basis_matrix |-> tables_forward_basis)
  else $error("%m: host read of basis bank %0d meets a commit of another sample", regs_basis_bank);

  // The chirp queues are sized for a chirp pulse every cycle
  queue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(timing_est_open && order_full)
                   && !(timing_est_close && flags_full)
                   && !(timing_est_open && bank_full && !ref_est_done))
  else $error("%m: chirp queue overflow");

  // A record is lost only on a full queue with no pop in its cycle
  record_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_regs_err_lost == (dec_err_valid && record_full && !record_pop))
  else $error("%m: error record lost without a report");

  record_kept_c :
  cover property (@(posedge clk) disable iff (!rst_n) dec_err_valid && record_full && record_pop);

endmodule

bind hrs_estimator hrs_estimator_checker #(
    .CLOSE_TO_DONE(CLOSE_TO_DONE)
) estimator_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .timing_est_open        (timing_est_open),
    .timing_est_open_dropped(timing_est_open_dropped),
    .timing_est_open_entry  (timing_est_open_entry),
    .timing_est_close       (timing_est_close),
    .ref_est_done           (ref_est_done),
    .ref_est_valid          (ref_est_valid),
    .ref_est_index          (ref_est_index),
    .ref_est_early_valid    (ref_est_early_valid),
    .ref_est_early_index    (ref_est_early_index),
    .ref_est_early_done     (ref_est_early_done),
    .dec_busy               (dec_busy),
    .dec_waiting            (u_decide.dec_waiting),
    .dec_queue_pop          (dec_queue_pop),
    .triage_decide          (triage_decide),
    .triage_unfitted        (triage_unfitted),
    .triage_drop            (triage_drop),
    .decision_full          (decision_full),
    .decision_count         (decision_count),
    .unfitted_count         (u_decide.unused_unfitted_count),
    .held                   (held_q),
    .open_projected         (open_projected),
    .dec_chirp              (u_decide.chirp_q),
    .open_chirp             (timing_est_open_rec.chirp[11:0]),
    .open_bank              (timing_est_open_rec.basis_bank),
    .proj_dec_closed        (proj_dec_closed),
    .proj_add               (u_project.valid_s5),
    .proj_add_buffer        (u_project.buffer_s5),
    .proj_close             (u_project.done_s5),
    .proj_close_buffer      (u_project.done_buffer_s5),
    .dec_proj_release       (dec_proj_release),
    .dec_proj_release_buffer(dec_proj_release_buffer),
    .acc_low                (u_project.acc_low_q),
    .acc_high               (u_project.acc_high_q),
    .acc_carry              (u_project.acc_carry_q),
    .est_cbuf_fit_valid     (est_cbuf_fit_valid),
    .est_cbuf_fit_entry     (est_cbuf_fit_entry),
    .est_cbuf_fit           (est_cbuf_fit),
    .regs_basis_en          (regs_basis_en),
    .regs_basis_we          (regs_basis_we),
    .regs_basis_matrix      (regs_basis_matrix),
    .regs_basis_bank        (regs_basis_bank),
    .est_regs_basis_busy    (est_regs_basis_busy),
    .regs_est_basis_loaded  (regs_est_basis_loaded),
    .proj_basis_rd_en       (proj_basis_rd_en),
    .proj_basis_rd_bank     (proj_basis_rd_bank),
    .tables_write           (u_tables.write_q),
    .tables_write_bank      (u_tables.write_bank_q),
    .tables_commit          (u_tables.write_commit),
    .tables_forward_basis   (u_tables.forward_basis),
    .order_full             (order_full),
    .flags_full             (flags_full),
    .bank_full              (bank_full),
    .record_full            (record_full),
    .record_pop             (record_pop),
    .dec_err_valid          (dec_err_valid),
    .est_regs_err_lost      (est_regs_err_lost)
);
