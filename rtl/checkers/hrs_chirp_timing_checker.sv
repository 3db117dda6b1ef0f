// ----------------------------------------------------------------------------
// hrs_chirp_timing_checker.sv : chirp and bank ownership assertions
// ----------------------------------------------------------------------------

module hrs_chirp_timing_checker
  import hrs_pkg::*;
#(
    parameter int N_STREAMS = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input hrs_beat_tag_t [N_STREAMS-1:0] timing_cond_tag,
    input logic          [N_STREAMS-1:0] ingest_timing_valid,
    input logic                          cbuf_timing_free,
    input logic                          cbuf_timing_free_bank,
    input logic                          timing_cbuf_open,
    input logic                          timing_cbuf_open_bank,
    input logic                          timing_cbuf_close,
    input logic                          timing_cbuf_close_bank,
    input logic                          timing_regs_err_valid,
    input hrs_err_rec_t                  timing_regs_err,
    input logic                          regs_timing_err_ready,
    input logic                          chirp_next,
    input logic                          open_now,
    input logic                          open_dropped,
    input logic                          open_bank,
    input logic                          frame_end_now,
    input logic                          count_end_q,
    input logic                          records_lost
);

  logic [1:0] owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      if (timing_cbuf_close) begin
        owned_q[timing_cbuf_close_bank] <= 1'b0;
      end
      if (timing_cbuf_open) begin
        owned_q[timing_cbuf_open_bank] <= 1'b1;
      end
    end
  end

  // Bank ownership
  open_free_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_now && !open_dropped |-> cbuf_timing_free && open_bank == cbuf_timing_free_bank)
  else $error("%m: chirp opened without a free bank");

  open_unowned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open |-> !owned_q[timing_cbuf_open_bank]
                           || (timing_cbuf_close && timing_cbuf_close_bank == timing_cbuf_open_bank))
  else $error("%m: bank %0d opened twice", timing_cbuf_open_bank);

  close_owned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_close |-> owned_q[timing_cbuf_close_bank])
  else $error("%m: bank %0d closed without an open", timing_cbuf_close_bank);

  one_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      owned_q
  ) <= 1 || (timing_cbuf_close && $countones(
      owned_q
  ) == 2))
  else $error("%m: two chirps open");

  // Tags
  for (genvar stream = 0; stream < N_STREAMS; stream++) begin : g_stream
    store_in_chirp_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_cond_tag[stream].store |-> ingest_timing_valid[stream] && chirp_next)
    else $error("%m: stream %0d stored outside a chirp", stream);

    store_one_bank_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_cond_tag[stream].store && timing_cond_tag[0].store
        |-> timing_cond_tag[stream].bank == timing_cond_tag[0].bank)
    else $error("%m: streams write two banks in one cycle");
  end

  // Frame ends, one a cycle
  frame_end_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_end_now && count_end_q))
  else $error("%m: two frame ends in one cycle");

  // Error log port
  err_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_regs_err_valid && !regs_timing_err_ready |=> timing_regs_err_valid
                                                          && $stable(
      timing_regs_err
  ))
  else $error("%m: error record withdrawn before it was taken");

  records_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) !records_lost)
  else $error("%m: chirp records lost, snapshot queue full");

endmodule

bind hrs_chirp_timing hrs_chirp_timing_checker #(
    .N_STREAMS(N_STREAMS)
) u_timing_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .timing_cond_tag       (timing_cond_tag),
    .ingest_timing_valid   (ingest_timing_valid),
    .cbuf_timing_free      (cbuf_timing_free),
    .cbuf_timing_free_bank (cbuf_timing_free_bank),
    .timing_cbuf_open      (timing_cbuf_open),
    .timing_cbuf_open_bank (timing_cbuf_open_bank),
    .timing_cbuf_close     (timing_cbuf_close),
    .timing_cbuf_close_bank(timing_cbuf_close_bank),
    .timing_regs_err_valid (timing_regs_err_valid),
    .timing_regs_err       (timing_regs_err),
    .regs_timing_err_ready (regs_timing_err_ready),
    .chirp_next            (chirp_next),
    .open_now              (open_now),
    .open_dropped          (open_dropped),
    .open_bank             (open_bank),
    .frame_end_now         (frame_end_now),
    .count_end_q           (count_end_q),
    .records_lost          (records_lost)
);
