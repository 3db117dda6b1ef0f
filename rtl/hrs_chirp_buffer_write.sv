// ----------------------------------------------------------------------------
// hrs_chirp_buffer_write.sv : ring position, pair queues and overrun decision
// ----------------------------------------------------------------------------

module hrs_chirp_buffer_write
  import hrs_pkg::*;
#(
    parameter int N_STREAMS  = 4,
    parameter int LOG2_NMAX  = 11,
    parameter int COND_DELAY = COND_LATENCY
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic             [   N_STREAMS-1:0]                     cond_cbuf_valid,
    input  hrs_cond_sample_t [   N_STREAMS-1:0][ REF_LANE-1:0]      cond_cbuf_data,
    input  logic             [   N_STREAMS-1:0][ REF_LANE-1:0]      cond_cbuf_clip,
    input  hrs_beat_tag_t    [   N_STREAMS-1:0]                     cond_cbuf_tag,
    input  hrs_beat_tag_t    [   N_STREAMS-1:0]                     timing_cbuf_tag,
    input  logic                                                    timing_cbuf_open,
    input  logic                                                    timing_cbuf_close,
    output logic                                                    cbuf_timing_overrun,
    input  logic                                                    cbuf_write_phase,
    input  logic                                                    cbuf_open_align,
    input  logic             [CBUF_ENTRY_W-1:0]                     cbuf_open_align_entry,
    input  logic                                                    cbuf_write_close_align,
    input  logic                                                    read_fetch_done,
    input  logic             [     LOG2_NMAX:0]                     read_write_fetch_end_q,
    input  logic             [CBUF_ENTRY_W-1:0]                     entries_head_entry,
    output logic                                                    write_entries_head_queued,
    output logic                                                    write_entries_end,
    output logic             [CBUF_ENTRY_W-1:0]                     write_entries_entry_q,
    output logic             [     LOG2_NMAX:0]                     write_entries_ptr_next,
    output logic                                                    write_entries_beat_live,
    output logic             [CBUF_ENTRY_W-1:0]                     write_entries_beat_entry,
    output logic             [   N_STREAMS-1:0]                     write_entries_beat_valid,
    output logic             [   N_STREAMS-1:0]                     write_entries_beat_accept,
    output logic                                                    write_entries_overrun_now,
    output logic             [   N_STREAMS-1:0]                     write_ram_queue_pop,
    output logic             [   N_STREAMS-1:0][LOG2_NMAX-1:0]      write_ram_addr,
    output hrs_cbuf_word_t   [   N_STREAMS-1:0][ REF_LANE-1:0][1:0] write_ram_data
);

  localparam int DEPTH = 2 ** LOG2_NMAX;
  localparam int ADDR_W = LOG2_NMAX;
  localparam int PTR_W = LOG2_NMAX + 1;
  localparam int WORD_W = $bits(hrs_cbuf_word_t);
  localparam int PAIR_W = 2 * WORD_W;
  localparam int RX_LANES = REF_LANE;
  localparam int QUEUE_DEPTH = 3;
  localparam int QUEUE_W = 2;
  localparam int ALIGN_DELAY = COND_DELAY - 1;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [QUEUE_W-1:0] queue_next(input logic [QUEUE_W-1:0] position);
    return position == QUEUE_W'(QUEUE_DEPTH - 1) ? '0 : position + QUEUE_W'(1);
  endfunction

  // ==========================================================================
  // Chirp position in the ring
  // ==========================================================================

  // The open chirp starts at write_ptr_q and may grow until it would reach
  // free_ptr_q, the oldest word still held. Pointers carry a wrap bit. The
  // room follows the free pointer a cycle late, which keeps the back-end
  // enable out of the room arithmetic and only ever errs on the safe side.
  logic                            write_active_q;
  logic                            write_overrun_q;
  logic [    PTR_W-1:0]            write_words_q;
  logic [    PTR_W-1:0]            write_ptr_q;
  logic [    PTR_W-1:0]            free_ptr_q;
  logic [    PTR_W-1:0]            room_q;

  logic [    PTR_W-1:0]            closing_words;
  logic [    PTR_W-1:0]            free_ptr_next;
  logic                            live_overrun;
  logic [N_STREAMS-1:0][PTR_W-1:0] beat_pair;
  logic [N_STREAMS-1:0]            beat_odd;
  logic                            overrun_align;
  logic [    PTR_W-1:0]            beat_words;

  // A close that reaches the write side ends the open chirp. An open with
  // no close before it ends it too, so a missing close cannot merge two
  // chirps.
  assign write_entries_end = write_active_q && (cbuf_write_close_align || cbuf_open_align);
  assign closing_words = write_entries_end && !write_overrun_q ? write_words_q : '0;
  assign write_entries_ptr_next = write_ptr_q + closing_words;
  assign free_ptr_next = read_fetch_done ? read_write_fetch_end_q : free_ptr_q;

  // Beats of the cycle of an open belong to the new chirp
  assign write_entries_beat_live = cbuf_open_align || (write_active_q && !cbuf_write_close_align);
  assign write_entries_beat_entry = cbuf_open_align ? cbuf_open_align_entry : write_entries_entry_q;
  assign live_overrun = !cbuf_open_align && write_overrun_q;

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      write_entries_beat_valid[stream] = cond_cbuf_valid[stream] && cond_cbuf_tag[stream].store;
      beat_pair[stream] = PTR_W'(cond_cbuf_tag[stream].index >> 1);
      beat_odd[stream] = cond_cbuf_tag[stream].index[0];
    end
  end

  // The overrun was decided on the same beats' tags COND_DELAY cycles
  // earlier and reaches this side through a delay line. That decision used
  // a room no larger than this one, so every beat it leaves alone fits and
  // no second compare is needed here.
  assign write_entries_overrun_now = write_entries_beat_live && !live_overrun && overrun_align;

  // Words the beats reach, taken before the overrun decision so that the
  // compare does not lead the maximum. An overrun clears the count anyway.
  localparam int STREAM_SLOTS = 1 << $clog2(N_STREAMS);

  always_comb begin
    logic [STREAM_SLOTS-1:0][PTR_W-1:0] reach;
    reach = '0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      write_entries_beat_accept[stream] = write_entries_beat_valid[stream] && write_entries_beat_live && !live_overrun && !write_entries_overrun_now;
      if (write_entries_beat_valid[stream] && write_entries_beat_live && !live_overrun) begin
        reach[stream] = beat_pair[stream] + PTR_W'(1);
      end
    end
    for (int width = STREAM_SLOTS / 2; width >= 1; width /= 2) begin
      for (int index = 0; index < width; index++) begin
        reach[index] = reach[2*index] > reach[2*index+1] ? reach[2*index] : reach[2*index+1];
      end
    end
    beat_words = reach[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_active_q        <= 1'b0;
      write_entries_entry_q <= '0;
      write_overrun_q       <= 1'b0;
      write_words_q         <= '0;
      write_ptr_q           <= '0;
      free_ptr_q            <= '0;
      room_q                <= PTR_W'(DEPTH);
    end else begin
      write_ptr_q <= write_entries_ptr_next;
      free_ptr_q  <= free_ptr_next;
      room_q      <= PTR_W'(DEPTH) - (write_entries_ptr_next - free_ptr_q);
      if (cbuf_open_align) begin
        write_active_q <= 1'b1;
        write_entries_entry_q <= cbuf_open_align_entry;
        write_overrun_q <= write_entries_overrun_now;
        write_words_q <= write_entries_overrun_now ? '0 : beat_words;
      end else begin
        if (write_entries_end) begin
          write_active_q <= 1'b0;
        end
        if (write_entries_overrun_now) begin
          write_overrun_q <= 1'b1;
          write_words_q   <= '0;
        end else if (beat_words > write_words_q) begin
          write_words_q <= beat_words;
        end
      end
    end
  end

  // ==========================================================================
  // Pair collectors and write queues
  // ==========================================================================

  logic           [N_STREAMS-1:0]                                                half_valid_q;
  hrs_cbuf_word_t [N_STREAMS-1:0][   RX_LANES-1:0]                               half_word_q;
  logic           [N_STREAMS-1:0][     ADDR_W-1:0]                               half_pair_q;
  logic           [N_STREAMS-1:0]                                                push_flush;
  logic           [N_STREAMS-1:0]                                                queue_push;
  logic           [N_STREAMS-1:0]                                                queue_load;
  logic           [N_STREAMS-1:0][    QUEUE_W-1:0]                               queue_head_q;
  logic           [N_STREAMS-1:0][    QUEUE_W-1:0]                               queue_count_q;
  logic           [N_STREAMS-1:0][    QUEUE_W-1:0]                               queue_tail;
  logic           [N_STREAMS-1:0][QUEUE_DEPTH-1:0][      ADDR_W-1:0]             queue_addr_q;
  logic           [N_STREAMS-1:0][QUEUE_DEPTH-1:0][CBUF_ENTRY_W-1:0]             queue_entry_q;
  logic           [N_STREAMS-1:0][QUEUE_DEPTH-1:0]                               queue_held;
  logic           [N_STREAMS-1:0][QUEUE_DEPTH-1:0][    RX_LANES-1:0][PAIR_W-1:0] queue_data_q;
  logic           [N_STREAMS-1:0][   RX_LANES-1:0][      PAIR_W-1:0]             pair_data;
  logic           [N_STREAMS-1:0][     ADDR_W-1:0]                               pair_addr;

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      // A half pair left at the close goes out with its second sample zero
      push_flush[stream] = write_entries_end && !write_overrun_q && half_valid_q[stream];
      queue_push[stream] = push_flush[stream] || (write_entries_beat_accept[stream] && beat_odd[stream]);
      write_ram_queue_pop[stream] = cbuf_write_phase && queue_count_q[stream] != '0;
      queue_tail[stream] = QUEUE_W'((int'(queue_head_q[stream]) + int'(queue_count_q[stream]))
                                    % QUEUE_DEPTH);
      // The tail slot takes every stored odd beat, accepted or not, so the
      // overrun decision does not reach the data enables. It is never the
      // head of a full queue.
      queue_load[stream] = (push_flush[stream] || (write_entries_beat_valid[stream] && beat_odd[stream]))
                         && (queue_count_q[stream] != QUEUE_W'(QUEUE_DEPTH) || write_ram_queue_pop[stream]);
      pair_addr[stream] = write_ptr_q[ADDR_W-1:0] + half_pair_q[stream];
      for (int lane = 0; lane < RX_LANES; lane++) begin
        hrs_cbuf_word_t odd_word;
        odd_word = '0;
        if (!push_flush[stream]) begin
          odd_word.clip = cond_cbuf_clip[stream][lane];
          odd_word.q = cond_cbuf_data[stream][lane].q;
          odd_word.i = cond_cbuf_data[stream][lane].i;
        end
        pair_data[stream][lane] = {odd_word, half_word_q[stream][lane]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q  <= '0;
      queue_head_q  <= '0;
      queue_count_q <= '0;
    end else begin
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        if (write_entries_beat_accept[stream] && !beat_odd[stream]) begin
          half_valid_q[stream] <= 1'b1;
        end else if (queue_push[stream] || write_entries_overrun_now) begin
          half_valid_q[stream] <= 1'b0;
        end
        if (write_ram_queue_pop[stream]) begin
          queue_head_q[stream] <= queue_next(queue_head_q[stream]);
        end
        queue_count_q[stream] <= queue_count_q[stream] + QUEUE_W'(queue_push[stream])
                               - QUEUE_W'(write_ram_queue_pop[stream]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (write_entries_beat_valid[stream] && !beat_odd[stream]) begin
        half_pair_q[stream] <= ADDR_W'(beat_pair[stream]);
        for (int lane = 0; lane < RX_LANES; lane++) begin
          half_word_q[stream][lane].clip <= cond_cbuf_clip[stream][lane];
          half_word_q[stream][lane].q    <= cond_cbuf_data[stream][lane].q;
          half_word_q[stream][lane].i    <= cond_cbuf_data[stream][lane].i;
        end
      end
      if (queue_load[stream]) begin
        queue_addr_q[stream][queue_tail[stream]]  <= pair_addr[stream];
        queue_entry_q[stream][queue_tail[stream]] <= write_entries_entry_q;
        queue_data_q[stream][queue_tail[stream]]  <= pair_data[stream];
      end
    end
  end

  // ==========================================================================
  // Chirp at the read head still queued
  // ==========================================================================

  // A chirp is read only once none of its pairs waits in a write queue. Its
  // close reaches the entry well after its last pair in normal operation, so
  // this holds by timing alone, and the check keeps it true by construction.
  always_comb begin
    write_entries_head_queued = 1'b0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      for (int position = 0; position < QUEUE_DEPTH; position++) begin
        queue_held[stream][position] = QUEUE_W'((position + QUEUE_DEPTH - int'(queue_head_q[stream]))
                                                % QUEUE_DEPTH) < queue_count_q[stream];
        if (queue_held[stream][position] && queue_entry_q[stream][position] == entries_head_entry) begin
          write_entries_head_queued = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // RAM write port
  // ==========================================================================

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      write_ram_addr[stream] = queue_addr_q[stream][queue_head_q[stream]];
      write_ram_data[stream] = queue_data_q[stream][queue_head_q[stream]];
    end
  end

  // ==========================================================================
  // Overrun decision on chirp timing's tags
  // ==========================================================================

  // Chirp timing charges an overrun to its open chirp, so the decision is
  // taken a cycle after the tag rather than at the write, COND_DELAY cycles
  // later. This side repeats the write side's chirp position on the tags and
  // the undelayed open and close. It sees the free pointer earlier than the
  // write side does, and the room only grows, so a beat it accepts always
  // fits when it is written.
  logic                            early_active_q;
  logic                            early_overrun_q;
  logic [    PTR_W-1:0]            early_words_q;
  logic [    PTR_W-1:0]            early_ptr_q;
  logic [    PTR_W-1:0]            early_room_q;
  logic [N_STREAMS-1:0]            tag_store_q;
  logic [N_STREAMS-1:0][PTR_W-1:0] tag_pair_q;

  logic                            early_end;
  logic [    PTR_W-1:0]            early_closing;
  logic [    PTR_W-1:0]            early_ptr_next;
  logic                            early_live;
  logic                            early_live_overrun;
  logic [    PTR_W-1:0]            early_live_room;
  logic [N_STREAMS-1:0]            early_over;
  logic                            early_overrun;
  logic [    PTR_W-1:0]            early_beat_words;
  logic [ALIGN_DELAY:1]            early_overrun_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_store_q <= '0;
    end else begin
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        tag_store_q[stream] <= timing_cbuf_tag[stream].store;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      tag_pair_q[stream] <= PTR_W'(timing_cbuf_tag[stream].index >> 1);
    end
  end

  assign early_end          = early_active_q && (timing_cbuf_close || timing_cbuf_open);
  assign early_closing      = early_end && !early_overrun_q ? early_words_q : '0;
  assign early_ptr_next     = early_ptr_q + early_closing;
  assign early_live         = timing_cbuf_open || (early_active_q && !timing_cbuf_close);
  assign early_live_overrun = !timing_cbuf_open && early_overrun_q;
  assign early_live_room    = timing_cbuf_open ? early_room_q - early_closing : early_room_q;

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      early_over[stream] = tag_store_q[stream] && tag_pair_q[stream] >= early_live_room;
    end
  end

  assign early_overrun = early_live && !early_live_overrun && |early_over;

  always_comb begin
    early_beat_words = '0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (tag_store_q[stream] && tag_pair_q[stream] + PTR_W'(1) > early_beat_words) begin
        early_beat_words = tag_pair_q[stream] + PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_active_q  <= 1'b0;
      early_overrun_q <= 1'b0;
      early_words_q   <= '0;
      early_ptr_q     <= '0;
      early_room_q    <= PTR_W'(DEPTH);
    end else begin
      early_ptr_q  <= early_ptr_next;
      early_room_q <= PTR_W'(DEPTH) - (early_ptr_next - free_ptr_q);
      if (timing_cbuf_open) begin
        early_active_q  <= 1'b1;
        early_overrun_q <= early_overrun;
        early_words_q   <= early_overrun ? '0 : early_beat_words;
      end else begin
        if (early_end) begin
          early_active_q <= 1'b0;
        end
        if (early_overrun) begin
          early_overrun_q <= 1'b1;
          early_words_q   <= '0;
        end else if (!early_live_overrun && early_live && early_beat_words > early_words_q) begin
          early_words_q <= early_beat_words;
        end
      end
    end
  end

  // Pulse in the cycle after the tag, while the chirp is still open
  assign cbuf_timing_overrun = early_overrun;

  // The decision reaches the write side with the beats it concerns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_overrun_delay_q <= '0;
    end else begin
      early_overrun_delay_q[1] <= early_overrun;
      for (int stage = 2; stage <= ALIGN_DELAY; stage++) begin
        early_overrun_delay_q[stage] <= early_overrun_delay_q[stage-1];
      end
    end
  end

  assign overrun_align = early_overrun_delay_q[ALIGN_DELAY];

endmodule
