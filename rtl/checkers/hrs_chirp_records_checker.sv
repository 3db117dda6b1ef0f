// ----------------------------------------------------------------------------
// hrs_chirp_records_checker.sv : chirp timing record accounting
// ----------------------------------------------------------------------------

module hrs_chirp_records_checker
  import hrs_pkg::*;
#(
    parameter int N_STREAMS = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             close_valid,
    input logic          [   N_STREAMS-1:0] close_short,
    input logic          [   N_STREAMS-1:0] close_long,
    input logic          [   N_STREAMS-1:0] close_misaligned,
    input logic          [   N_STREAMS-1:0] close_late,
    input logic          [MAX_CHANNELS-1:0] close_clip,
    input logic                             close_ref_clip,
    input hrs_err_code_e                    close_drop_code,
    input logic                             close_overrun,
    input logic                             close_timeout,
    input logic          [   N_STREAMS-1:0] stray_start,
    input logic          [   N_STREAMS-1:0] wait_start,
    input logic          [    STREAM_W+2:0] records_lost,
    input logic                             record_push,
    input logic                             snap_empty,
    input logic                             snap_full,
    input logic          [   N_STREAMS-1:0] stray_pending,
    input logic          [   N_STREAMS-1:0] wait_pending
);

  localparam int SNAP_DEPTH = 4;
  localparam int CHIRP_RECORDS = 4 * N_STREAMS + 3;

  // ==========================================================================
  // Records made, taken and lost
  // ==========================================================================

  // Records made this cycle, counted from the inputs
  int made;
  int held_q;
  int held_next;

  always_comb begin
    made = 0;
    if (close_valid) begin
      made += $countones(close_short) + $countones(close_long);
      made += $countones(close_misaligned) + $countones(close_late);
      made += int'(|close_clip || close_ref_clip);
      made += int'(close_drop_code != ERR_NONE);
      made += int'(close_timeout);
    end
    made += $countones(stray_start) + $countones(wait_start);
  end

  // Records held in the queue: made, less those sent on and those reported
  // lost. Every record is one or the other once the queue is idle.
  assign held_next = held_q + made - int'(record_push) - int'(records_lost);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 0;
    end else begin
      held_q <= held_next;
    end
  end

  held_bounds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q >= 0 && held_q <= SNAP_DEPTH * CHIRP_RECORDS + 2 * N_STREAMS)
  else $error("%m: %0d records held, outside the queue", held_q);

  records_accounted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_empty && stray_pending == '0 && wait_pending == '0 |-> held_q == 0)
  else $error("%m: %0d records neither sent nor reported lost", held_q);

  // A chirp's records are lost only when the snapshots are full
  snap_loss_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && !snap_full && stray_start == '0 && wait_start == '0
      |-> records_lost == '0)
  else $error("%m: records reported lost with room in the queue");

  overrun_is_dropped_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && close_overrun |-> close_drop_code == ERR_DROPPED)
  else $error("%m: overrun chirp closed without code DROPPED");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  snap_lost_c :
  cover property (@(posedge clk) disable iff (!rst_n) close_valid && snap_full && records_lost != '0);

  run_lost_c :
  cover property (@(posedge clk) disable iff (!rst_n) !close_valid && records_lost != '0);

endmodule

bind hrs_chirp_records hrs_chirp_records_checker #(
    .N_STREAMS(N_STREAMS)
) u_records_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .close_valid     (close_valid),
    .close_short     (close_short),
    .close_long      (close_long),
    .close_misaligned(close_misaligned),
    .close_late      (close_late),
    .close_clip      (close_clip),
    .close_ref_clip  (close_ref_clip),
    .close_drop_code (close_drop_code),
    .close_overrun   (close_overrun),
    .close_timeout   (close_timeout),
    .stray_start     (stray_start),
    .wait_start      (wait_start),
    .records_lost    (records_lost),
    .record_push     (record_push),
    .snap_empty      (snap_empty),
    .snap_full       (snap_full),
    .stray_pending   (stray_pending_q),
    .wait_pending    (wait_pending_q)
);
