// ----------------------------------------------------------------------------
// hrs_chirp_buffer_checker.sv : pool, entry, slot and read-port assertions
// ----------------------------------------------------------------------------

module hrs_chirp_buffer_checker
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_STREAMS = 4,
    parameter int N_LANES = 2,
    parameter int LOG2_NMAX = 11,
    parameter int GROUP_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic timing_cbuf_open,
    input logic [CBUF_ENTRY_W-1:0] timing_cbuf_open_entry,
    input logic est_cbuf_fit_valid,
    input logic [CBUF_ENTRY_W-1:0] est_cbuf_fit_entry,
    input logic [CBUF_ENTRIES-1:0] entry_used_q,
    input logic [CBUF_ENTRIES-1:0] entry_closed_q,
    input logic [CBUF_ENTRIES-1:0] entry_fit_q,
    input logic [CBUF_ENTRIES-1:0] entry_overrun_q,
    input logic [CBUF_ENTRIES-1:0] entry_release,
    input logic [CBUF_ENTRIES-1:0][LOG2_NMAX:0] entry_base_q,
    input logic [CBUF_ENTRIES-1:0][LOG2_NMAX:0] entry_end_q,
    input logic [CBUF_ENTRY_W:0] alloc_q,
    input logic [CBUF_ENTRY_W:0] head_q,
    input logic cbuf_write_close_align,
    input logic [CBUF_ENTRY_W-1:0] close_align_entry,
    input logic write_active_q,
    input logic [CBUF_ENTRY_W-1:0] write_entries_entry_q,
    input logic write_overrun_q,
    input logic write_entries_end,
    input logic [LOG2_NMAX:0] write_words_q,
    input logic [LOG2_NMAX:0] write_ptr_q,
    input logic [LOG2_NMAX:0] write_entries_ptr_next,
    input logic [LOG2_NMAX:0] free_ptr_q,
    input logic [LOG2_NMAX:0] room_q,
    input logic write_entries_beat_live,
    input logic [N_STREAMS-1:0] write_entries_beat_valid,
    input logic [N_STREAMS-1:0] write_entries_beat_accept,
    input logic [N_STREAMS-1:0] beat_odd,
    input logic [N_STREAMS-1:0][LOG2_NMAX:0] beat_pair,
    input logic [N_STREAMS-1:0] half_valid_q,
    input logic [N_STREAMS-1:0][LOG2_NMAX-1:0] half_pair_q,
    input logic [N_STREAMS-1:0] queue_push,
    input logic [N_STREAMS-1:0] write_ram_queue_pop,
    input logic [N_STREAMS-1:0][1:0] queue_count_q,
    input logic [N_STREAMS-1:0][1:0] queue_head_q,
    input logic [N_STREAMS-1:0][2:0][LOG2_NMAX-1:0] queue_addr_q,
    input logic [N_STREAMS-1:0][LOG2_NMAX-1:0] pair_addr,
    input logic [N_STREAMS-1:0][LOG2_NMAX-1:0] write_ram_addr,
    input logic entries_read_start,
    input logic head_ready,
    input logic slot_available,
    input logic [CBUF_ENTRY_W-1:0] entries_head_entry,
    input logic read_entries_fetch_active_q,
    input logic fetch_issue,
    input logic read_fetch_done,
    input logic [GROUP_W-1:0] fetch_group_q,
    input logic [CBUF_ENTRY_W-1:0] read_entries_fetch_entry_q,
    input logic [LOG2_NMAX-1:0] read_ram_addr,
    input logic fetch_stored,
    input logic [2:0] ahead_samples_q,
    input logic out_active_q,
    input logic [N_SLOTS-1:0] slot_valid_q,
    input hrs_slot_t [N_SLOTS-1:0] slot_q,
    input logic [SLOT_W-1:0] entries_read_free_slot,
    input logic dma_cbuf_release,
    input logic [SLOT_W-1:0] dma_cbuf_release_slot,
    input logic be_en,
    input logic cbuf_be_valid,
    input hrs_cond_sample_t [N_LANES-1:0] cbuf_be_data,
    input logic [N_LANES-1:0] cbuf_be_clip,
    input hrs_block_sb_t cbuf_be_sb
);

  localparam int DEPTH = 2 ** LOG2_NMAX;
  localparam int PTR_W = LOG2_NMAX + 1;
  localparam int ADDR_W = LOG2_NMAX;
  localparam int QUEUE_DEPTH = 3;
  localparam int READS_PER_PAIR = REF_LANE / N_LANES;
  localparam int COUNT_W = PTR_W + 6;
  localparam int GAP_W = LOG2_NMAX + 2;

  // ==========================================================================
  // Words held and the ring
  // ==========================================================================

  logic [PTR_W-1:0] held_closed;
  logic [  PTR_W:0] held_words;

  assign held_closed = write_ptr_q - free_ptr_q;
  assign held_words  = {1'b0, held_closed} + (write_active_q ? {1'b0, write_words_q} : '0);

  words_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) held_words <= (PTR_W + 1)'(DEPTH))
  else $error("%m: %0d words held, more than %0d", held_words, DEPTH);

  room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, room_q} + {1'b0, held_closed} <= (PTR_W + 1)'(DEPTH))
  else $error("%m: room %0d larger than the words not held", room_q);

  open_at_pointer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_active_q |-> entry_base_q[write_entries_entry_q] == write_ptr_q)
  else $error("%m: open chirp does not start at the write pointer");

  overrun_holds_nothing_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_overrun_q |-> write_words_q == '0)
  else $error("%m: overrun chirp still holds words");

  overrun_pointer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_entries_end && write_overrun_q |-> write_entries_ptr_next == entry_base_q[write_entries_entry_q])
  else $error("%m: overrun chirp moved the write pointer");

  read_at_free_pointer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      entries_read_start |-> entry_base_q[entries_head_entry] == free_ptr_q)
  else $error("%m: chirp read out of ring order");

  beat_in_chirp_a :
  assert property (@(posedge clk) disable iff (!rst_n) |write_entries_beat_valid |-> write_entries_beat_live)
  else $error("%m: stored beat with no chirp open at the write side");

  close_names_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_write_close_align |-> write_active_q && write_entries_entry_q == close_align_entry)
  else $error("%m: close of entry %0d, which is not open", close_align_entry);

  // ==========================================================================
  // Pair collectors and write queues
  // ==========================================================================

  // Base of the chirp of every queued pair, to check the word against the
  // chirps still held when it is written
  logic [N_STREAMS-1:0][QUEUE_DEPTH-1:0][PTR_W-1:0] shadow_base_q;
  logic [N_STREAMS-1:0][            1:0]            shadow_head_q;
  logic [N_STREAMS-1:0][            1:0]            shadow_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
    end else begin
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        if (queue_push[stream]) begin
          shadow_base_q[stream][shadow_tail_q[stream]] <= write_ptr_q;
          shadow_tail_q[stream] <= shadow_tail_q[stream] == 2'd2 ? 2'd0 : shadow_tail_q[stream] + 2'd1;
        end
        if (write_ram_queue_pop[stream]) begin
          shadow_head_q[stream] <= shadow_head_q[stream] == 2'd2 ? 2'd0 : shadow_head_q[stream] + 2'd1;
        end
      end
    end
  end

  for (genvar stream = 0; stream < N_STREAMS; stream++) begin : g_stream
    logic [PTR_W-1:0] older_words;
    logic [PTR_W-1:0] write_offset;

    // Words of the chirps older than the pair's own, counted from the oldest
    assign older_words  = shadow_base_q[stream][shadow_head_q[stream]] - free_ptr_q;
    assign write_offset = {1'b0, write_ram_addr[stream] - free_ptr_q[ADDR_W-1:0]};

    queue_overflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_push[stream] && !write_ram_queue_pop[stream] |-> queue_count_q[stream] != 2'(QUEUE_DEPTH))
    else $error("%m: write queue of stream %0d overflows", stream);

    pair_order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_entries_beat_accept[stream] && beat_odd[stream]
        |-> half_valid_q[stream] && {1'b0, half_pair_q[stream]} == beat_pair[stream])
    else $error("%m: stream %0d odd sample without its pair", stream);

    pair_start_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_entries_beat_accept[stream] && !beat_odd[stream] |-> !half_valid_q[stream] || write_entries_end)
    else $error("%m: stream %0d even sample over a waiting half", stream);

    pair_in_room_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_push[stream] |-> {1'b0, pair_addr[stream] - write_ptr_q[ADDR_W-1:0]} < room_q
                               || !write_active_q)
    else $error("%m: stream %0d pair outside the open chirp's room", stream);

    // The last pairs of a chirp are still queued for a few cycles after
    // its close, so the read of a short chirp must not overtake them
    logic queued_here;

    always_comb begin
      queued_here = 1'b0;
      for (int position = 0; position < QUEUE_DEPTH; position++) begin
        logic [1:0] slot;
        slot = 2'((int'(queue_head_q[stream]) + position) % QUEUE_DEPTH);
        if (position < int'(queue_count_q[stream]) && queue_addr_q[stream][slot] == read_ram_addr) begin
          queued_here = 1'b1;
        end
      end
    end

    read_after_write_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_issue && fetch_stored && (int'(fetch_group_q) * N_LANES) / REF_LANE == stream
        |-> !queued_here)
    else $error("%m: stream %0d word %0d read before its write", stream, read_ram_addr);

    write_free_word_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_ram_queue_pop[stream] |-> write_offset >= older_words)
    else
      $error(
          "%m: stream %0d writes word %0d, %0d words held before its chirp from %0d",
          stream,
          write_ram_addr[stream],
          older_words,
          free_ptr_q
      );
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  open_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_cbuf_open |-> timing_cbuf_open_entry == alloc_q[CBUF_ENTRY_W-1:0]
                           && !entry_used_q[timing_cbuf_open_entry])
  else $error("%m: entry %0d opened out of order or in use", timing_cbuf_open_entry);

  pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (CBUF_ENTRY_W + 1)'(alloc_q - head_q) <= (CBUF_ENTRY_W + 1)'(CBUF_ENTRIES))
  else $error("%m: more entries pending than exist");

  fit_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_cbuf_fit_valid |-> entry_used_q[est_cbuf_fit_entry] && !entry_fit_q[est_cbuf_fit_entry])
  else $error("%m: fit for entry %0d, which is free or decided", est_cbuf_fit_entry);

  read_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      entries_read_start |-> entry_used_q[entries_head_entry] && entry_closed_q[entries_head_entry]
                     && !entry_overrun_q[entries_head_entry])
  else $error("%m: read of entry %0d, which is not closed", entries_head_entry);

  for (genvar entry = 0; entry < CBUF_ENTRIES; entry++) begin : g_entry
    release_used_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_release[entry] |-> entry_used_q[entry])
    else $error("%m: entry %0d freed while free", entry);

    release_read_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_fetch_done && read_entries_fetch_entry_q == CBUF_ENTRY_W'(entry) |-> !entry_overrun_q[entry])
    else $error("%m: overrun entry %0d read", entry);
  end

  // Every stored word is read once per channel group: pairs pushed for an
  // entry against the RAM reads of its fetch
  logic [CBUF_ENTRIES-1:0][COUNT_W-1:0] pushed_q;
  logic [CBUF_ENTRIES-1:0][COUNT_W-1:0] fetched_q;
  logic [     COUNT_W-1:0]              pushed_now;
  logic [     COUNT_W-1:0]              fetched_final;

  always_comb begin
    pushed_now = '0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      pushed_now += COUNT_W'(queue_push[stream]);
    end
  end

  assign fetched_final = fetched_q[read_entries_fetch_entry_q] + COUNT_W'(fetch_issue && fetch_stored);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q  <= '0;
      fetched_q <= '0;
    end else begin
      if (pushed_now != '0) begin
        pushed_q[write_entries_entry_q] <= pushed_q[write_entries_entry_q] + pushed_now;
      end
      if (fetch_issue && fetch_stored) begin
        fetched_q[read_entries_fetch_entry_q] <= fetched_final;
      end
      if (timing_cbuf_open) begin
        pushed_q[timing_cbuf_open_entry]  <= '0;
        fetched_q[timing_cbuf_open_entry] <= '0;
      end
    end
  end

  read_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fetch_done |-> fetched_final == COUNT_W'(READS_PER_PAIR) * pushed_q[read_entries_fetch_entry_q])
  else
    $error(
        "%m: entry %0d read %0d words, %0d pairs stored",
        read_entries_fetch_entry_q,
        fetched_final,
        pushed_q[read_entries_fetch_entry_q]
    );

  read_in_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_issue && fetch_stored
      |-> {1'b0, read_ram_addr - entry_base_q[read_entries_fetch_entry_q][ADDR_W-1:0]}
          < entry_end_q[read_entries_fetch_entry_q] - entry_base_q[read_entries_fetch_entry_q])
  else $error("%m: read of word %0d outside its chirp", read_ram_addr);

  // A closed and decided chirp with a free slot waits at most for the
  // chirp being read out, the gap after it and the fetch of the next one
  localparam int PROGRESS_BOUND = 2 * (N_CHANNELS / N_LANES) * DEPTH + 3 * DEPTH + 8;
  localparam int WAIT_W = $clog2(PROGRESS_BOUND + 1);

  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!(head_ready && slot_available && !entries_read_start)) begin
      wait_q <= '0;
    end else if (be_en && wait_q != WAIT_W'(PROGRESS_BOUND)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  progress_a :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < WAIT_W'(PROGRESS_BOUND))
  else $error("%m: a ready chirp waited %0d advances for its read", wait_q);

  fetch_entry_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_entries_fetch_active_q |-> entry_used_q[read_entries_fetch_entry_q])
  else $error("%m: fetch of a free entry");

  // ==========================================================================
  // Read-ahead and read port
  // ==========================================================================

  ahead_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_samples_q <= 3'd4)
  else $error("%m: read-ahead holds %0d samples", ahead_samples_q);

  ahead_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && out_active_q |-> ahead_samples_q != '0)
  else $error("%m: read-ahead empty inside a chirp");

  stall_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) !be_en |=> $stable(
      cbuf_be_valid
  ) && $stable(
      cbuf_be_sb
  ) && (!cbuf_be_valid || ($stable(
      cbuf_be_data
  ) && $stable(
      cbuf_be_clip
  ))))
  else $error("%m: read side moved without the enable");

  chirp_contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && cbuf_be_valid && !(cbuf_be_sb.last && cbuf_be_sb.chirp_last) |=> cbuf_be_valid)
  else $error("%m: idle cycle inside a chirp");

  // Advances without a sample since the last chirp left the read port
  logic               port_chirp_end;
  logic               port_chirp_start;
  logic [  GAP_W-1:0] port_idle_q;
  logic [LOG2N_W-1:0] port_log2n_q;
  logic               port_seen_q;
  logic [  PTR_W-1:0] port_last_size;
  logic [  PTR_W-1:0] port_size;
  logic [  GAP_W+1:0] port_gap;

  assign port_chirp_end = be_en && cbuf_be_valid && cbuf_be_sb.last && cbuf_be_sb.chirp_last;
  assign port_chirp_start = be_en && cbuf_be_valid && cbuf_be_sb.first && cbuf_be_sb.group == '0;
  assign port_last_size = PTR_W'(1) << port_log2n_q;
  assign port_size = PTR_W'(1) << cbuf_be_sb.log2n;
  assign port_gap = port_last_size > port_size ? 3 * (GAP_W + 2)'(port_last_size - port_size) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_idle_q  <= '0;
      port_log2n_q <= '0;
      port_seen_q  <= 1'b0;
    end else if (port_chirp_end) begin
      port_idle_q  <= '0;
      port_log2n_q <= cbuf_be_sb.log2n;
      port_seen_q  <= 1'b1;
    end else if (be_en && !cbuf_be_valid && port_idle_q != '1) begin
      port_idle_q <= port_idle_q + 1'b1;
    end
  end

  size_gap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_chirp_start && port_seen_q && port_idle_q != '1 |-> (GAP_W + 2)'(port_idle_q) >= port_gap)
  else
    $error(
        "%m: chirp of N %0d started %0d advances after N %0d",
        port_size,
        port_idle_q,
        port_last_size
    );

  // ==========================================================================
  // Slots
  // ==========================================================================

  release_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cbuf_release |-> slot_valid_q[dma_cbuf_release_slot])
  else $error("%m: slot %0d released while free", dma_cbuf_release_slot);

  slot_take_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) entries_read_start |-> !slot_valid_q[entries_read_free_slot])
  else $error("%m: read started into slot %0d, which is in use", entries_read_free_slot);

  block_slot_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_be_valid |-> slot_valid_q[cbuf_be_sb.slot])
  else $error("%m: block names slot %0d, which is free", cbuf_be_sb.slot);

  block_fit_id_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_be_valid |-> cbuf_be_sb.fit_id == slot_q[cbuf_be_sb.slot].fit.fit_id)
  else $error("%m: block fit identity differs from slot %0d", cbuf_be_sb.slot);

  for (genvar slot = 0; slot < N_SLOTS; slot++) begin : g_slot
    slot_stable_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_valid_q[slot] |=> !slot_valid_q[slot] || ($stable(
        slot_q[slot].rec
    ) && $stable(
        slot_q[slot].fit
    ) && $stable(
        slot_q[slot].coef
    ) && $stable(
        slot_q[slot].flags
    ) && $stable(
        slot_q[slot].exp_chirp
    )))
    else $error("%m: slot %0d changed while held", slot);

    // Every block of a held chirp applies one fit
    slot_fit_held_a :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q[slot] && $past(
        slot_valid_q[slot]
    ) |-> $stable(
        slot_q[slot].coef
    ) && $stable(
        slot_q[slot].fit
    ))
    else $error("%m: slot %0d changed its coefficients or fit while held", slot);
  end

  // Slot of the chirp leaving the read side
  logic              out_chirp_q;
  logic [SLOT_W-1:0] out_chirp_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_chirp_q      <= 1'b0;
      out_chirp_slot_q <= '0;
    end else if (port_chirp_start) begin
      out_chirp_q      <= !port_chirp_end;
      out_chirp_slot_q <= cbuf_be_sb.slot;
    end else if (port_chirp_end) begin
      out_chirp_q <= 1'b0;
    end
  end

  chirp_one_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_be_valid && out_chirp_q |-> cbuf_be_sb.slot == out_chirp_slot_q)
  else $error("%m: slot changed from %0d to %0d inside a chirp", out_chirp_slot_q, cbuf_be_sb.slot);

endmodule

bind hrs_chirp_buffer hrs_chirp_buffer_checker #(
    .N_CHANNELS(N_CHANNELS),
    .N_STREAMS (N_STREAMS),
    .N_LANES   (N_LANES),
    .LOG2_NMAX (LOG2_NMAX),
    .GROUP_W   (GROUP_W)
) u_cbuf_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .timing_cbuf_open           (timing_cbuf_open),
    .timing_cbuf_open_entry     (timing_cbuf_open_entry),
    .est_cbuf_fit_valid         (est_cbuf_fit_valid),
    .est_cbuf_fit_entry         (est_cbuf_fit_entry),
    .entry_used_q               (u_entries.entry_used_q),
    .entry_closed_q             (u_entries.entry_closed_q),
    .entry_fit_q                (u_entries.entry_fit_q),
    .entry_overrun_q            (u_entries.entry_overrun_q),
    .entry_release              (u_entries.entry_release),
    .entry_base_q               (u_entries.entry_base_q),
    .entry_end_q                (u_entries.entry_end_q),
    .alloc_q                    (u_entries.alloc_q),
    .head_q                     (u_entries.head_q),
    .cbuf_write_close_align     (cbuf_write_close_align),
    .close_align_entry          (close_entry_delay_q[ALIGN_DELAY]),
    .write_active_q             (u_write.write_active_q),
    .write_entries_entry_q      (write_entries_entry_q),
    .write_overrun_q            (u_write.write_overrun_q),
    .write_entries_end          (write_entries_end),
    .write_words_q              (u_write.write_words_q),
    .write_ptr_q                (u_write.write_ptr_q),
    .write_entries_ptr_next     (write_entries_ptr_next),
    .free_ptr_q                 (u_write.free_ptr_q),
    .room_q                     (u_write.room_q),
    .write_entries_beat_live    (write_entries_beat_live),
    .write_entries_beat_valid   (write_entries_beat_valid),
    .write_entries_beat_accept  (write_entries_beat_accept),
    .beat_odd                   (u_write.beat_odd),
    .beat_pair                  (u_write.beat_pair),
    .half_valid_q               (u_write.half_valid_q),
    .half_pair_q                (u_write.half_pair_q),
    .queue_push                 (u_write.queue_push),
    .write_ram_queue_pop        (write_ram_queue_pop),
    .queue_count_q              (u_write.queue_count_q),
    .queue_head_q               (u_write.queue_head_q),
    .queue_addr_q               (u_write.queue_addr_q),
    .pair_addr                  (u_write.pair_addr),
    .write_ram_addr             (write_ram_addr),
    .entries_read_start         (entries_read_start),
    .head_ready                 (u_entries.head_ready),
    .slot_available             (u_entries.slot_available),
    .entries_head_entry         (entries_head_entry),
    .read_entries_fetch_active_q(read_entries_fetch_active_q),
    .fetch_issue                (u_read.fetch_issue),
    .read_fetch_done            (read_fetch_done),
    .fetch_group_q              (u_read.fetch_group_q),
    .read_entries_fetch_entry_q (read_entries_fetch_entry_q),
    .read_ram_addr              (read_ram_addr),
    .fetch_stored               (u_read.fetch_keep[0]),
    .ahead_samples_q            (u_read.ahead_samples_q),
    .out_active_q               (u_read.out_active_q),
    .slot_valid_q               (u_entries.slot_valid_q),
    .slot_q                     (u_entries.slot_q),
    .entries_read_free_slot     (entries_read_free_slot),
    .dma_cbuf_release           (dma_cbuf_release),
    .dma_cbuf_release_slot      (dma_cbuf_release_slot),
    .be_en                      (be_en),
    .cbuf_be_valid              (cbuf_be_valid),
    .cbuf_be_data               (cbuf_be_data),
    .cbuf_be_clip               (cbuf_be_clip),
    .cbuf_be_sb                 (cbuf_be_sb)
);
