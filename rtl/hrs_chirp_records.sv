// ----------------------------------------------------------------------------
// hrs_chirp_records.sv : error records of chirp timing
// ----------------------------------------------------------------------------

module hrs_chirp_records
  import hrs_pkg::*;
#(
    parameter int N_STREAMS = 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   close_valid,
    input  logic          [            11:0]       close_frame,
    input  logic          [            11:0]       close_chirp,
    input  logic          [   N_STREAMS-1:0]       close_short,
    input  logic          [   N_STREAMS-1:0]       close_long,
    input  logic          [   N_STREAMS-1:0]       close_misaligned,
    input  logic          [   N_STREAMS-1:0]       close_tlast,
    input  logic          [   N_STREAMS-1:0]       close_late,
    input  logic          [MAX_CHANNELS-1:0]       close_clip,
    input  logic                                   close_ref_clip,
    input  hrs_err_code_e                          close_drop_code,
    input  logic                                   close_overrun,
    input  logic                                   close_frame_full,
    input  logic          [            15:0]       close_count,
    input  logic                                   close_timeout,
    input  logic          [   N_STREAMS-1:0][15:0] close_delivered,
    input  logic          [    SAMPLE_W-1:0]       close_samples,
    input  logic          [   N_STREAMS-1:0]       stray_start,
    input  logic          [   N_STREAMS-1:0]       wait_start,
    input  logic          [            11:0]       event_frame,
    input  logic          [            11:0]       event_chirp,
    output logic          [    STREAM_W+2:0]       records_lost,
    output logic                                   records_err_valid,
    output hrs_err_rec_t                           records_err,
    input  logic                                   records_err_ready
);

  localparam int SNAP_DEPTH = 4;
  localparam int RECORD_DEPTH = 8;
  localparam int LOST_W = STREAM_W + 3;

  // Record positions of one chirp, in code order
  localparam int POS_SHORT = 0;
  localparam int POS_LONG = POS_SHORT + N_STREAMS;
  localparam int POS_MISALIGNED = POS_LONG + N_STREAMS;
  localparam int POS_LATE = POS_MISALIGNED + N_STREAMS;
  localparam int POS_CLIP = POS_LATE + N_STREAMS;
  localparam int POS_DROP = POS_CLIP + 1;
  localparam int POS_TIMEOUT = POS_DROP + 1;
  localparam int N_POS = POS_TIMEOUT + 1;
  localparam int POS_W = $clog2(N_POS);

  typedef struct packed {
    logic [11:0]                frame;
    logic [11:0]                chirp;
    logic [N_POS-1:0]           pending;
    logic [N_STREAMS-1:0]       tlast;
    logic [MAX_CHANNELS-1:0]    clip;
    logic                       ref_clip;
    hrs_err_code_e              drop_code;
    logic                       overrun;
    logic                       frame_full;
    logic [15:0]                count;
    logic [N_STREAMS-1:0][15:0] delivered;
    logic [SAMPLE_W-1:0]        samples;
  } snapshot_t;

  localparam int SNAP_W = $bits(snapshot_t);
  localparam int RECORD_W = $bits(hrs_err_rec_t);

  snapshot_t                                       snap_in;
  logic                                            snap_push;
  snapshot_t                                       snap_head;
  logic                                            snap_full;
  logic                                            snap_empty;
  logic                                            snap_pop;
  logic         [                 N_POS-1:0]       snap_done_q;
  logic         [                 N_POS-1:0]       snap_left;
  logic         [                 POS_W-1:0]       snap_pos;
  hrs_err_rec_t                                    walk_record;

  logic         [             N_STREAMS-1:0]       stray_pending_q;
  logic         [             N_STREAMS-1:0]       wait_pending_q;
  logic         [             N_STREAMS-1:0]       stray_grant;
  logic         [             N_STREAMS-1:0]       wait_grant;
  logic         [             N_STREAMS-1:0]       stray_take;
  logic         [             N_STREAMS-1:0]       wait_take;
  hrs_err_rec_t                                    event_record;

  logic         [             N_STREAMS-1:0][11:0] stray_frame_q;
  logic         [             N_STREAMS-1:0][11:0] stray_chirp_q;
  logic         [             N_STREAMS-1:0][11:0] wait_frame_q;
  logic         [             N_STREAMS-1:0][11:0] wait_chirp_q;

  logic                                            record_push;
  logic                                            record_pop;
  logic                                            record_room;
  hrs_err_rec_t                                    record_in;
  logic                                            record_full;
  logic                                            record_empty;
  // Occupancy outputs of the queues are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            record_almost_full;
  logic         [  $clog2(SNAP_DEPTH+1)-1:0]       snap_count;
  logic         [$clog2(RECORD_DEPTH+1)-1:0]       record_count;
  logic                                            snap_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Chirp snapshots
  // ==========================================================================

  always_comb begin
    snap_in = '0;
    snap_in.frame = close_frame;
    snap_in.chirp = close_chirp;
    snap_in.pending[POS_SHORT+:N_STREAMS] = close_short;
    snap_in.pending[POS_LONG+:N_STREAMS] = close_long;
    snap_in.pending[POS_MISALIGNED+:N_STREAMS] = close_misaligned;
    snap_in.pending[POS_LATE+:N_STREAMS] = close_late;
    snap_in.pending[POS_CLIP] = |close_clip | close_ref_clip;
    snap_in.pending[POS_DROP] = close_drop_code != ERR_NONE;
    snap_in.pending[POS_TIMEOUT] = close_timeout;
    snap_in.tlast = close_tlast;
    snap_in.clip = close_clip;
    snap_in.ref_clip = close_ref_clip;
    snap_in.drop_code = close_drop_code;
    snap_in.overrun = close_overrun;
    snap_in.frame_full = close_frame_full;
    snap_in.count = close_count;
    snap_in.delivered = close_delivered;
    snap_in.samples = close_samples;
  end

  // A chirp with nothing to log takes no entry. A chirp that closes while
  // four wait is still taken when the oldest leaves in that cycle.
  assign snap_push = close_valid && snap_in.pending != '0 && (!snap_full || snap_pop);

  hrs_fifo #(
      .DEPTH(SNAP_DEPTH),
      .WIDTH(SNAP_W)
  ) u_snapshots (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (snap_push),
      .fifo_push_data  (snap_in),
      .fifo_full       (snap_full),
      .fifo_almost_full(snap_almost_full),
      .fifo_pop        (snap_pop),
      .fifo_pop_data   (snap_head),
      .fifo_empty      (snap_empty),
      .fifo_count      (snap_count)
  );

  // ==========================================================================
  // Walk one snapshot
  // ==========================================================================

  assign snap_left = snap_empty ? '0 : snap_head.pending & ~snap_done_q;

  always_comb begin
    snap_pos = '0;
    for (int pos = N_POS - 1; pos >= 0; pos--) begin
      if (snap_left[pos]) begin
        snap_pos = POS_W'(pos);
      end
    end
  end

  always_comb begin
    int stream;
    walk_record = '0;
    walk_record.frame = snap_head.frame;
    walk_record.chirp = snap_head.chirp;
    stream = 0;
    if (int'(snap_pos) < POS_LONG) begin
      stream = int'(snap_pos) - POS_SHORT;
      walk_record.code = ERR_SHORT;
      walk_record.source = CHANNEL_W'(stream);
      walk_record.detail = 32'(snap_head.delivered[stream]);
    end else if (int'(snap_pos) < POS_MISALIGNED) begin
      stream = int'(snap_pos) - POS_LONG;
      walk_record.code = ERR_LONG;
      walk_record.source = CHANNEL_W'(stream);
      walk_record.detail = 32'(snap_head.delivered[stream] - 16'(snap_head.samples));
    end else if (int'(snap_pos) < POS_LATE) begin
      stream = int'(snap_pos) - POS_MISALIGNED;
      walk_record.code = ERR_MISALIGNED;
      walk_record.source = CHANNEL_W'(stream);
      walk_record.detail = 32'(snap_head.tlast[stream]);
    end else if (int'(snap_pos) < POS_CLIP) begin
      stream = int'(snap_pos) - POS_LATE;
      walk_record.code = ERR_LATE;
      walk_record.source = CHANNEL_W'(stream);
    end else if (int'(snap_pos) == POS_CLIP) begin
      walk_record.code   = ERR_CLIP;
      walk_record.detail = {15'd0, snap_head.ref_clip, snap_head.clip};
    end else if (int'(snap_pos) == POS_DROP) begin
      walk_record.code = snap_head.drop_code;
      if (snap_head.overrun || (snap_head.drop_code == ERR_NO_DESC && snap_head.frame_full)) begin
        walk_record.detail = 32'd1;
      end else if (snap_head.drop_code == ERR_OVER_COUNT) begin
        walk_record.detail = 32'(snap_head.count);
      end
    end else begin
      walk_record.code = ERR_TIMEOUT;
    end
  end

  // ==========================================================================
  // Stray and input-wait runs
  // ==========================================================================

  always_comb begin
    stray_grant = '0;
    wait_grant  = '0;
    if (snap_left == '0 && record_room) begin
      for (int stream = N_STREAMS - 1; stream >= 0; stream--) begin
        if (stray_pending_q[stream]) begin
          stray_grant = N_STREAMS'(1) << stream;
        end
      end
      if (stray_grant == '0) begin
        for (int stream = N_STREAMS - 1; stream >= 0; stream--) begin
          if (wait_pending_q[stream]) begin
            wait_grant = N_STREAMS'(1) << stream;
          end
        end
      end
    end
  end

  // Frame and chirp numbers are taken when a run starts, because a chirp
  // may open before the run's record reaches the queue.
  assign stray_take = stray_start & ~(stray_pending_q & ~stray_grant);
  assign wait_take  = wait_start & ~(wait_pending_q & ~wait_grant);

  always_comb begin
    event_record = '0;
    event_record.code = stray_grant != '0 ? ERR_STRAY : ERR_INPUT_WAIT;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (stray_grant[stream]) begin
        event_record.source = CHANNEL_W'(stream);
        event_record.frame  = stray_frame_q[stream];
        event_record.chirp  = stray_chirp_q[stream];
      end
      if (wait_grant[stream]) begin
        event_record.source = CHANNEL_W'(stream);
        event_record.frame  = wait_frame_q[stream];
        event_record.chirp  = wait_chirp_q[stream];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_pending_q <= '0;
      wait_pending_q  <= '0;
    end else begin
      stray_pending_q <= (stray_pending_q & ~stray_grant) | stray_start;
      wait_pending_q  <= (wait_pending_q & ~wait_grant) | wait_start;
    end
  end

  // Run numbers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_frame_q <= '0;
      stray_chirp_q <= '0;
      wait_frame_q  <= '0;
      wait_chirp_q  <= '0;
    end else begin
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        if (stray_take[stream]) begin
          stray_frame_q[stream] <= event_frame;
          stray_chirp_q[stream] <= event_chirp;
        end
        if (wait_take[stream]) begin
          wait_frame_q[stream] <= event_frame;
          wait_chirp_q[stream] <= event_chirp;
        end
      end
    end
  end

  // ==========================================================================
  // Lost records
  // ==========================================================================

  // A chirp that finds the snapshots full loses every record it brings. A
  // stray or input-wait run that finds its stream's record still pending is
  // lost too, because the pending bit holds one record.
  logic [   LOST_W-1:0] snap_lost;
  logic [   LOST_W-1:0] run_lost;
  logic [N_STREAMS-1:0] stray_lost;
  logic [N_STREAMS-1:0] wait_lost;

  assign stray_lost = stray_start & ~stray_take;
  assign wait_lost  = wait_start & ~wait_take;

  always_comb begin
    snap_lost = '0;
    if (close_valid && snap_full && !snap_pop) begin
      for (int pos = 0; pos < N_POS; pos++) begin
        snap_lost += LOST_W'(snap_in.pending[pos]);
      end
    end
    run_lost = '0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      run_lost += LOST_W'(stray_lost[stream]) + LOST_W'(wait_lost[stream]);
    end
  end

  assign records_lost = snap_lost + run_lost;

  // ==========================================================================
  // Record queue
  // ==========================================================================

  assign record_pop = records_err_valid && records_err_ready;
  assign record_room = !record_full || record_pop;
  assign record_push = record_room && (snap_left != '0 || stray_grant != '0 || wait_grant != '0);
  assign record_in = snap_left != '0 ? walk_record : event_record;
  assign snap_pop = !snap_empty && snap_left == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_done_q <= '0;
    end else if (snap_pop) begin
      snap_done_q <= '0;
    end else if (record_push && snap_left != '0) begin
      snap_done_q <= snap_done_q | (N_POS'(1) << snap_pos);
    end
  end

  hrs_fifo #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH(RECORD_W)
  ) u_records (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (record_push),
      .fifo_push_data  (record_in),
      .fifo_full       (record_full),
      .fifo_almost_full(record_almost_full),
      .fifo_pop        (record_pop),
      .fifo_pop_data   (records_err),
      .fifo_empty      (record_empty),
      .fifo_count      (record_count)
  );

  assign records_err_valid = !record_empty;

endmodule
