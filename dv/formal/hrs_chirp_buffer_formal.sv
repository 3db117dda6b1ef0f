// ----------------------------------------------------------------------------
// hrs_chirp_buffer_formal.sv : sample pool, entry and read-order proofs
// ----------------------------------------------------------------------------

module hrs_chirp_buffer_formal
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 4,
    parameter int N_STREAMS = 1,
    parameter int N_LANES = 2,
    parameter int LOG2_NMAX = 3,
    parameter int COND_DELAY = 2,
    parameter int PROGRESS_BOUND = 72
) (
    input logic                                              clk,
    input logic                                              want_open,
    input logic                                              want_close,
    input logic             [             1:0]               want_log2n,
    input logic             [             3:0]               want_samples,
    input logic             [   N_STREAMS-1:0]               want_beat,
    input hrs_cond_sample_t [   N_STREAMS-1:0][REF_LANE-1:0] beat_data,
    input logic             [   N_STREAMS-1:0][REF_LANE-1:0] beat_clip,
    input hrs_chirp_rec_t                                    open_rec,
    input hrs_coef_t                                         open_coef,
    input hrs_chirp_flags_t                                  close_flags,
    input logic                                              want_fit,
    input logic             [CBUF_ENTRY_W-1:0]               fit_pick,
    input hrs_fit_status_t                                   fit_status,
    input hrs_coef_t                                         fit_coef,
    input logic                                              be_en,
    input logic                                              want_release,
    input logic             [      SLOT_W-1:0]               release_slot
);

  localparam int DEPTH = 2 ** LOG2_NMAX;
  localparam int PTR_W = LOG2_NMAX + 1;
  localparam int ADDR_W = LOG2_NMAX;
  localparam int QUEUE_DEPTH = 3;
  localparam int READS_PER_PAIR = REF_LANE / N_LANES;
  localparam int N_GROUPS = N_CHANNELS / N_LANES;
  localparam int COUNT_W = 8;
  localparam int GAP_W = LOG2_NMAX + 2;
  localparam int WAIT_W = 8;

  logic                                rst_n;
  logic             [   N_STREAMS-1:0] cond_cbuf_valid;
  hrs_beat_tag_t    [   N_STREAMS-1:0] cond_cbuf_tag;
  hrs_beat_tag_t    [   N_STREAMS-1:0] tag_now;
  logic                                timing_cbuf_open;
  logic             [CBUF_ENTRY_W-1:0] timing_cbuf_open_entry;
  hrs_chirp_rec_t                      timing_cbuf_open_rec;
  logic                                timing_cbuf_close;
  logic             [CBUF_ENTRY_W-1:0] timing_cbuf_close_entry;
  logic                                cbuf_timing_free;
  logic             [CBUF_ENTRY_W-1:0] cbuf_timing_free_entry;
  logic                                cbuf_timing_overrun;
  logic                                est_cbuf_fit_valid;
  logic             [CBUF_ENTRY_W-1:0] est_cbuf_fit_entry;
  logic                                cbuf_be_valid;
  hrs_cond_sample_t [     N_LANES-1:0] cbuf_be_data;
  logic             [     N_LANES-1:0] cbuf_be_clip;
  hrs_block_sb_t                       cbuf_be_sb;
  hrs_slot_t        [     N_SLOTS-1:0] cbuf_be_slots;
  logic             [     N_SLOTS-1:0] cbuf_be_slot_valid;
  logic                                dma_cbuf_release;
  logic             [             2:0] cbuf_regs_entries_used;
  logic             [             1:0] cbuf_regs_window_busy;
  logic             [             1:0] cbuf_regs_basis_busy;
  logic                                cbuf_regs_be_busy;

  hrs_chirp_buffer #(
      .N_CHANNELS(N_CHANNELS),
      .N_STREAMS (N_STREAMS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX),
      .COND_DELAY(COND_DELAY)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cond_cbuf_valid        (cond_cbuf_valid),
      .cond_cbuf_data         (beat_data),
      .cond_cbuf_clip         (beat_clip),
      .cond_cbuf_tag          (cond_cbuf_tag),
      .timing_cbuf_tag        (tag_now),
      .timing_cbuf_open       (timing_cbuf_open),
      .timing_cbuf_open_entry (timing_cbuf_open_entry),
      .timing_cbuf_open_rec   (timing_cbuf_open_rec),
      .timing_cbuf_open_coef  (open_coef),
      .timing_cbuf_close      (timing_cbuf_close),
      .timing_cbuf_close_entry(timing_cbuf_close_entry),
      .timing_cbuf_close_flags(close_flags),
      .cbuf_timing_free       (cbuf_timing_free),
      .cbuf_timing_free_entry (cbuf_timing_free_entry),
      .cbuf_timing_overrun    (cbuf_timing_overrun),
      .est_cbuf_fit_valid     (est_cbuf_fit_valid),
      .est_cbuf_fit_entry     (est_cbuf_fit_entry),
      .est_cbuf_fit           (fit_status),
      .est_cbuf_coef          (fit_coef),
      .be_en                  (be_en),
      .cbuf_be_valid          (cbuf_be_valid),
      .cbuf_be_data           (cbuf_be_data),
      .cbuf_be_clip           (cbuf_be_clip),
      .cbuf_be_sb             (cbuf_be_sb),
      .cbuf_be_slots          (cbuf_be_slots),
      .cbuf_be_slot_valid     (cbuf_be_slot_valid),
      .dma_cbuf_release       (dma_cbuf_release),
      .dma_cbuf_release_slot  (release_slot),
      .cbuf_regs_entries_used (cbuf_regs_entries_used),
      .cbuf_regs_window_busy  (cbuf_regs_window_busy),
      .cbuf_regs_basis_busy   (cbuf_regs_basis_busy),
      .cbuf_regs_be_busy      (cbuf_regs_be_busy)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ==========================================================================
  // Chirp timing
  // ==========================================================================

  // A request closes the open chirp and opens the next one, which is
  // dropped when no entry is free at the request. The open reaches the
  // buffer one cycle later, from flops, as in chirp timing. Sizes are N of
  // 2 to N_MAX and S of 1 to N.
  logic                                  chirp_open_q;
  logic [CBUF_ENTRY_W-1:0]               chirp_entry_q;
  logic                                  chirp_dropped_q;
  logic                                  open_pending_q;
  logic [     LOG2N_W-1:0]               chirp_log2n_q;
  logic [    SAMPLE_W-1:0]               chirp_samples_q;
  logic [   N_STREAMS-1:0][SAMPLE_W-1:0] delivered_q;
  logic                                  close_now;
  logic                                  chirp_next;
  logic                                  tag_dropped;
  logic [     LOG2N_W-1:0]               pick_log2n;
  logic [    SAMPLE_W-1:0]               pick_size;
  logic [    SAMPLE_W-1:0]               pick_samples;
  logic [    SAMPLE_W-1:0]               now_samples;

  assign pick_log2n = want_log2n == 2'd0 ? LOG2N_W'(1) : want_log2n == 2'd1 ? LOG2N_W'(2)
                                                     : LOG2N_W'(LOG2_NMAX);
  assign pick_size = SAMPLE_W'(1) << pick_log2n;
  assign pick_samples = SAMPLE_W'(want_samples) >= pick_size ? pick_size
                                                             : SAMPLE_W'(want_samples) + 1'b1;

  assign close_now = chirp_open_q && (want_close || want_open);
  assign chirp_next = want_open || (chirp_open_q && !close_now);
  assign tag_dropped = want_open ? !cbuf_timing_free : chirp_dropped_q;
  assign now_samples = want_open ? pick_samples : chirp_samples_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_open_q            <= 1'b0;
      chirp_entry_q           <= '0;
      chirp_dropped_q         <= 1'b0;
      open_pending_q          <= 1'b0;
      chirp_log2n_q           <= LOG2N_W'(1);
      chirp_samples_q         <= SAMPLE_W'(1);
      delivered_q             <= '0;
      timing_cbuf_close       <= 1'b0;
      timing_cbuf_close_entry <= '0;
    end else begin
      chirp_open_q      <= chirp_next;
      open_pending_q    <= want_open;
      timing_cbuf_close <= close_now && !chirp_dropped_q;
      if (want_open) begin
        chirp_entry_q   <= cbuf_timing_free_entry;
        chirp_dropped_q <= !cbuf_timing_free;
        chirp_log2n_q   <= pick_log2n;
        chirp_samples_q <= pick_samples;
      end
      if (close_now) begin
        timing_cbuf_close_entry <= chirp_entry_q;
      end
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        if (want_open) begin
          delivered_q[stream] <= SAMPLE_W'(want_beat[stream]);
        end else if (want_beat[stream] && chirp_next && delivered_q[stream] != '1) begin
          delivered_q[stream] <= delivered_q[stream] + 1'b1;
        end
      end
    end
  end

  assign timing_cbuf_open       = open_pending_q && !chirp_dropped_q;
  assign timing_cbuf_open_entry = chirp_entry_q;

  always_comb begin
    timing_cbuf_open_rec         = open_rec;
    timing_cbuf_open_rec.log2n   = chirp_log2n_q;
    timing_cbuf_open_rec.samples = chirp_samples_q;
  end

  // ==========================================================================
  // Conditioner delay of the beat tags, shortened to COND_DELAY
  // ==========================================================================

  logic          [COND_DELAY-1:0][   N_STREAMS-1:0] tag_valid_q;
  hrs_beat_tag_t [COND_DELAY-1:0][   N_STREAMS-1:0] tag_q;
  logic          [COND_DELAY-1:0][CBUF_ENTRY_W-1:0] tag_entry_q;

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      logic [SAMPLE_W-1:0] index;
      index = want_open ? '0 : delivered_q[stream];
      tag_now[stream] = '0;
      tag_now[stream].store = want_beat[stream] && chirp_next && !tag_dropped
                            && index < now_samples;
      tag_now[stream].index = INDEX_W'(index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
      tag_q       <= '0;
      tag_entry_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[COND_DELAY-2:0], want_beat};
      tag_q <= {tag_q[COND_DELAY-2:0], tag_now};
      tag_entry_q <= {
        tag_entry_q[COND_DELAY-2:0], want_open ? cbuf_timing_free_entry : chirp_entry_q
      };
    end
  end

  assign cond_cbuf_valid = tag_valid_q[COND_DELAY-1];
  assign cond_cbuf_tag   = tag_q[COND_DELAY-1];

  // ==========================================================================
  // Estimator: one decision per closed entry, in any order
  // ==========================================================================

  logic [CBUF_ENTRIES-1:0] awaiting_q;

  assign est_cbuf_fit_valid = want_fit && awaiting_q[fit_pick];
  assign est_cbuf_fit_entry = fit_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_q <= '0;
    end else begin
      for (int entry = 0; entry < CBUF_ENTRIES; entry++) begin
        if (timing_cbuf_close && timing_cbuf_close_entry == CBUF_ENTRY_W'(entry)) begin
          awaiting_q[entry] <= 1'b1;
        end else if (est_cbuf_fit_valid && fit_pick == CBUF_ENTRY_W'(entry)) begin
          awaiting_q[entry] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Slot release
  // ==========================================================================

  // A slot is released only after the last block of its chirp has left
  logic [N_SLOTS-1:0] slot_done_q;
  logic               chirp_leaves;
  logic               chirp_start;

  assign chirp_leaves = be_en && cbuf_be_valid && cbuf_be_sb.last && cbuf_be_sb.chirp_last;
  assign chirp_start = be_en && cbuf_be_valid && cbuf_be_sb.first && cbuf_be_sb.group == '0;
  assign dma_cbuf_release = want_release && slot_done_q[release_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done_q <= '0;
    end else begin
      for (int slot = 0; slot < N_SLOTS; slot++) begin
        if (chirp_leaves && cbuf_be_sb.slot == SLOT_W'(slot)) begin
          slot_done_q[slot] <= 1'b1;
        end else if (dma_cbuf_release && release_slot == SLOT_W'(slot)) begin
          slot_done_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Observers
  // ==========================================================================

  // Chirp base of every queued pair
  logic [QUEUE_DEPTH-1:0][PTR_W-1:0] shadow_base_q;
  logic [            1:0]            shadow_head_q;
  logic [            1:0]            shadow_tail_q;
  logic [      PTR_W-1:0]            older_words;
  logic [      PTR_W-1:0]            write_offset;
  logic                              queued_here;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
    end else begin
      if (dut.u_write.queue_push[0]) begin
        shadow_base_q[shadow_tail_q] <= dut.u_write.write_ptr_q;
        shadow_tail_q <= shadow_tail_q == 2'd2 ? 2'd0 : shadow_tail_q + 2'd1;
      end
      if (dut.write_ram_queue_pop[0]) begin
        shadow_head_q <= shadow_head_q == 2'd2 ? 2'd0 : shadow_head_q + 2'd1;
      end
    end
  end

  assign older_words  = shadow_base_q[shadow_head_q] - dut.u_write.free_ptr_q;
  assign write_offset = {1'b0, dut.write_ram_addr[0] - dut.u_write.free_ptr_q[ADDR_W-1:0]};

  always_comb begin
    queued_here = 1'b0;
    for (int position = 0; position < QUEUE_DEPTH; position++) begin
      logic [1:0] slot;
      slot = 2'((int'(dut.u_write.queue_head_q[0]) + position) % QUEUE_DEPTH);
      if (position < int'(dut.u_write.queue_count_q[0])
          && dut.u_write.queue_addr_q[0][slot] == dut.read_ram_addr) begin
        queued_here = 1'b1;
      end
    end
  end

  // Pairs stored and words read per entry
  logic [CBUF_ENTRIES-1:0][COUNT_W-1:0] pushed_q;
  logic [CBUF_ENTRIES-1:0][COUNT_W-1:0] fetched_q;
  logic [     COUNT_W-1:0]              fetched_final;
  logic                                 word_read;

  assign word_read = dut.u_read.fetch_issue && dut.u_read.fetch_keep[0];
  assign fetched_final = fetched_q[dut.read_entries_fetch_entry_q] + COUNT_W'(word_read);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q  <= '0;
      fetched_q <= '0;
    end else begin
      if (dut.u_write.queue_push[0]) begin
        pushed_q[dut.write_entries_entry_q] <= pushed_q[dut.write_entries_entry_q] + 1'b1;
      end
      if (word_read) begin
        fetched_q[dut.read_entries_fetch_entry_q] <= fetched_final;
      end
      if (timing_cbuf_open) begin
        pushed_q[timing_cbuf_open_entry]  <= '0;
        fetched_q[timing_cbuf_open_entry] <= '0;
      end
    end
  end

  // Entries opened and not yet freed
  logic [CBUF_ENTRIES-1:0] owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      for (int entry = 0; entry < CBUF_ENTRIES; entry++) begin
        if (timing_cbuf_open && timing_cbuf_open_entry == CBUF_ENTRY_W'(entry)) begin
          owned_q[entry] <= 1'b1;
        end else if (dut.u_entries.entry_release[entry]) begin
          owned_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Size of the chirp that last started at the output
  logic               start_seen_q;
  logic [LOG2N_W-1:0] start_log2n_q;
  logic [  PTR_W-1:0] start_size;
  logic [  PTR_W-1:0] hand_size;
  logic [  GAP_W-1:0] hand_gap;
  logic               out_start_now;

  assign out_start_now = dut.u_read.take_now && !dut.u_read.out_active_q;
  assign start_size = PTR_W'(1) << start_log2n_q;
  assign hand_size = PTR_W'(1) << dut.u_read.hand_log2n_q;
  assign hand_gap = start_seen_q && start_size > hand_size ? GAP_W'(3 * (start_size - hand_size))
                                                          : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q  <= 1'b0;
      start_log2n_q <= '0;
    end else if (out_start_now) begin
      start_seen_q  <= 1'b1;
      start_log2n_q <= dut.u_read.hand_log2n_q;
    end
  end

  // Chirp being read at the port
  logic              in_chirp_q;
  logic [SLOT_W-1:0] chirp_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_chirp_q   <= 1'b0;
      chirp_slot_q <= '0;
    end else if (chirp_start) begin
      in_chirp_q   <= !chirp_leaves;
      chirp_slot_q <= cbuf_be_sb.slot;
    end else if (chirp_leaves) begin
      in_chirp_q <= 1'b0;
    end
  end

  // Advances a ready chirp has waited for its read to start
  logic              head_waiting;
  logic [WAIT_W-1:0] wait_q;

  assign head_waiting = dut.u_entries.head_ready && dut.u_entries.slot_available && !dut.entries_read_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!head_waiting) begin
      wait_q <= '0;
    end else if (be_en && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Invariants for the induction
  // ==========================================================================

`ifndef CBUF_BOUNDED

  logic [CBUF_ENTRIES-1:0] pending_set;
  logic [CBUF_ENTRY_W-1:0] newest_entry;
  logic [CBUF_ENTRY_W-1:0] chirp_entry;
  logic [CBUF_ENTRY_W-1:0] close_entry;
  logic [CBUF_ENTRY_W-1:0] align_entry;
  logic [CBUF_ENTRY_W-1:0] write_entry;
  logic [CBUF_ENTRY_W-1:0] fetch_entry;
  logic                    chirp_live;

  always_comb begin
    for (int entry = 0; entry < CBUF_ENTRIES; entry++) begin
      pending_set[entry] = {1'b0, CBUF_ENTRY_W'(CBUF_ENTRY_W'(entry) - dut.entries_head_entry)}
          < dut.u_entries.pending;
    end
  end

  assign newest_entry = dut.u_entries.alloc_q[CBUF_ENTRY_W-1:0] - 1'b1;
  assign chirp_entry  = chirp_entry_q;
  assign close_entry  = timing_cbuf_close_entry;
  assign align_entry  = dut.cbuf_open_align_entry;
  assign write_entry  = dut.write_entries_entry_q;
  assign fetch_entry  = dut.read_entries_fetch_entry_q;
  assign chirp_live   = chirp_open_q && !chirp_dropped_q && !open_pending_q;

  for (genvar entry = 0; entry < CBUF_ENTRIES; entry++) begin : g_entry
    cbuf_inv_awaiting_a :
    assert property (@(posedge clk) !rst_n || !awaiting_q[entry]
                     || (owned_q[entry] && !dut.u_entries.entry_fit_q[entry]));

    cbuf_inv_awaiting_write_a :
    assert property (@(posedge clk) !rst_n || !awaiting_q[entry]
                     || !(dut.u_write.write_active_q && write_entry == CBUF_ENTRY_W'(entry))
                     || (dut.cbuf_write_close_align && dut.close_entry_delay_q[1] == CBUF_ENTRY_W'(entry)));

    cbuf_inv_pending_a :
    assert property (@(posedge clk) !rst_n || !pending_set[entry]
                     || dut.u_entries.entry_overrun_q[entry]
                     || owned_q[entry]);

    cbuf_inv_held_a :
    assert property (@(posedge clk) !rst_n || !owned_q[entry] || pending_set[entry]
                     || dut.u_entries.entry_overrun_q[entry]
                     || (dut.read_entries_fetch_active_q && fetch_entry == CBUF_ENTRY_W'(entry)));

    cbuf_inv_closed_a :
    assert property (@(posedge clk) !rst_n || !dut.u_entries.entry_closed_q[entry]
                     || !(dut.u_write.write_active_q && write_entry == CBUF_ENTRY_W'(entry)));

    for (genvar stage = 1; stage <= COND_DELAY + 4; stage++) begin : g_close
      cbuf_inv_closing_a :
      assert property (@(posedge clk) !rst_n || !(dut.close_delay_q[stage]
                       && dut.close_entry_delay_q[stage] == CBUF_ENTRY_W'(entry))
                       || (owned_q[entry] && !dut.u_entries.entry_closed_q[entry]
                           && !(dut.read_entries_fetch_active_q && fetch_entry == CBUF_ENTRY_W'(entry))));
    end
  end

  // Ring: the fetched and pending chirps lie in open order from the free
  // pointer to the write pointer, each starting where the one before ends
  logic [       PTR_W-1:0]            span;
  logic [CBUF_ENTRIES-1:0]            member;
  logic [CBUF_ENTRIES-1:0]            base_ok;
  logic [CBUF_ENTRIES-1:0]            end_ok;
  logic [CBUF_ENTRIES-1:0][PTR_W-1:0] base_off;
  logic [CBUF_ENTRIES-1:0][PTR_W-1:0] end_off;
  logic [CBUF_ENTRY_W-1:0]            oldest;
  logic [CBUF_ENTRY_W-1:0]            newest;
  logic                               any_member;

  assign span = dut.u_write.write_ptr_q - dut.u_write.free_ptr_q;
  assign any_member = dut.read_entries_fetch_active_q || dut.u_entries.pending != '0;
  assign oldest = dut.read_entries_fetch_active_q ? fetch_entry : dut.entries_head_entry;
  assign newest = dut.u_entries.pending != '0
      ? CBUF_ENTRY_W'(dut.entries_head_entry + dut.u_entries.pending - 1'b1)
                                    : fetch_entry;

  always_comb begin
    for (int entry = 0; entry < CBUF_ENTRIES; entry++) begin
      member[entry] = pending_set[entry]
                    || (dut.read_entries_fetch_active_q && fetch_entry == CBUF_ENTRY_W'(entry));
      base_ok[entry] = member[entry] && !(dut.cbuf_open_align && align_entry == CBUF_ENTRY_W'(entry));
      end_ok[entry] = base_ok[entry]
                    && !(dut.u_write.write_active_q && write_entry == CBUF_ENTRY_W'(entry));
      base_off[entry] = dut.u_entries.entry_base_q[entry] - dut.u_write.free_ptr_q;
      end_off[entry] = dut.u_entries.entry_end_q[entry] - dut.u_write.free_ptr_q;
    end
  end

  cbuf_inv_fetch_copy_a :
  assert property (@(posedge clk) !rst_n || !dut.read_entries_fetch_active_q
                   || (dut.read_write_fetch_end_q == dut.u_entries.entry_end_q[fetch_entry]
                       && dut.u_read.fetch_base_q
                           == dut.u_entries.entry_base_q[fetch_entry][ADDR_W-1:0]));

  // Words stored per stream against the words a chirp holds
  logic [CBUF_ENTRIES-1:0][SAMPLE_W:0] stored_words;
  logic [CBUF_ENTRIES-1:0][ PTR_W-1:0] held_words;

  always_comb begin
    for (int entry = 0; entry < CBUF_ENTRIES; entry++) begin
      stored_words[entry] = ({1'b0, dut.u_entries.entry_received_q[entry][0]} + 1'b1) >> 1;
      held_words[entry]   = dut.u_entries.entry_end_q[entry] - dut.u_entries.entry_base_q[entry];
    end
  end

  cbuf_inv_write_stored_a :
  assert property (@(posedge clk) !rst_n || !dut.u_write.write_active_q
                   || dut.u_write.write_overrun_q
                   || stored_words[write_entry] <= (SAMPLE_W + 1)'(dut.u_write.write_words_q));

  cbuf_inv_fetch_received_a :
  assert property (@(posedge clk) !rst_n || !dut.read_entries_fetch_active_q
                   || dut.u_read.fetch_received_q == dut.u_entries.entry_received_q[fetch_entry]);

  // Stored beats in the conditioner delay against the received counts
  logic [CBUF_ENTRIES-1:0][SAMPLE_W-1:0] next_index;
  logic [    SAMPLE_W-1:0]               index_arrive;
  logic [    SAMPLE_W-1:0]               index_behind;
  logic                                  store_arrive;
  logic                                  store_behind;
  logic [CBUF_ENTRY_W-1:0]               entry_arrive;
  logic [CBUF_ENTRY_W-1:0]               entry_behind;
  logic [    SAMPLE_W-1:0]               stored_so_far;
  logic [    SAMPLE_W-1:0]               stored_expected;

  always_comb begin
    for (int entry = 0; entry < CBUF_ENTRIES; entry++) begin
      next_index[entry] = timing_cbuf_open && timing_cbuf_open_entry == CBUF_ENTRY_W'(entry) ? '0
                        : dut.u_entries.entry_received_q[entry][0];
    end
  end

  assign store_arrive = tag_valid_q[1][0] && tag_q[1][0].store;
  assign store_behind = tag_valid_q[0][0] && tag_q[0][0].store;
  assign index_arrive = SAMPLE_W'(tag_q[1][0].index);
  assign index_behind = SAMPLE_W'(tag_q[0][0].index);
  assign entry_arrive = tag_entry_q[1];
  assign entry_behind = tag_entry_q[0];
  assign stored_so_far = delivered_q[0] < chirp_samples_q ? delivered_q[0] : chirp_samples_q;
  assign stored_expected = store_behind && entry_behind == chirp_entry ? index_behind + 1'b1
                         : store_arrive && entry_arrive == chirp_entry ? index_arrive + 1'b1
                         : next_index[chirp_entry];

  cbuf_inv_arrive_a :
  assert property (@(posedge clk) !rst_n || !store_arrive
                   || dut.u_entries.entry_overrun_q[entry_arrive]
                   || (index_arrive == next_index[entry_arrive]
                       && entry_arrive == dut.write_entries_beat_entry && dut.write_entries_beat_live));

  cbuf_inv_behind_a :
  assert property (@(posedge clk) !rst_n || !store_behind
                   || dut.u_entries.entry_overrun_q[entry_behind]
                   || (store_arrive && entry_arrive == entry_behind
                       ? index_behind == index_arrive + 1'b1
                       : index_behind == next_index[entry_behind]));

  cbuf_inv_delivered_a :
  assert property (@(posedge clk) !rst_n || !(chirp_open_q && !chirp_dropped_q)
                   || dut.u_entries.entry_overrun_q[chirp_entry]
                   || stored_so_far == stored_expected);

  cbuf_inv_samples_a :
  assert property (@(posedge clk) !rst_n || !(chirp_open_q && !chirp_dropped_q)
                   || (chirp_samples_q <= SAMPLE_W'(DEPTH) && chirp_samples_q != '0));

  cbuf_inv_collector_a :
  assert property (@(posedge clk) !rst_n
                   || (dut.u_write.write_active_q && !dut.u_write.write_overrun_q
                       ? (dut.u_write.half_valid_q[0]
                          == dut.u_entries.entry_received_q[write_entry][0][0]
                          && (!dut.u_write.half_valid_q[0]
                              || SAMPLE_W'(dut.u_write.half_pair_q[0])
                                  == (dut.u_entries.entry_received_q[write_entry][0] - 1'b1) >> 1))
                       : !dut.u_write.half_valid_q[0]));

  cbuf_inv_fetch_word_a :
  assert property (@(posedge clk) !rst_n || !dut.read_entries_fetch_active_q
                   || (dut.u_read.fetch_word_q <= dut.u_read.fetch_last_word_q
                       && PTR_W'(dut.u_read.fetch_last_word_q)
                          == (PTR_W'(1) << dut.u_entries.entry_rec_q[fetch_entry].log2n) / 2
                             - 1'b1));

  cbuf_inv_chirp_size_a :
  assert property (@(posedge clk) !rst_n || !(chirp_open_q && !chirp_dropped_q)
                   || (chirp_log2n_q >= LOG2N_W'(1) && chirp_log2n_q <= LOG2N_W'(LOG2_NMAX)
                       && chirp_samples_q <= (SAMPLE_W'(1) << chirp_log2n_q)
                       && (open_pending_q
                           || (dut.u_entries.entry_rec_q[chirp_entry].log2n == chirp_log2n_q
                               && dut.u_entries.entry_rec_q[chirp_entry].samples
                                   == chirp_samples_q))));

  // Samples between the fetch and the output, counted from both sides
  localparam int POS_W = LOG2_NMAX + 4;

  logic [POS_W-1:0] out_size;
  logic [POS_W-1:0] out_taken;
  logic [POS_W-1:0] out_left;
  logic [POS_W-1:0] fetch_size;
  logic [POS_W-1:0] fetch_issued;
  logic [POS_W-1:0] hand_total;
  logic [POS_W-1:0] buffered;
  logic [POS_W-1:0] next_buffered;
  logic             fetch_on_out;

  assign out_size = POS_W'(dut.u_read.out_last_q) + 1'b1;
  assign out_taken = POS_W'(dut.u_read.out_group_q) * out_size + POS_W'(dut.u_read.out_sample_q);
  assign out_left = POS_W'(N_GROUPS) * out_size - out_taken;
  assign fetch_size = (POS_W'(dut.u_read.fetch_last_word_q) + 1'b1) << 1;
  assign fetch_issued = POS_W'(dut.u_read.fetch_group_q) * fetch_size
      + (POS_W'(dut.u_read.fetch_word_q) << 1);
  assign hand_total = POS_W'(N_GROUPS) * (POS_W'(dut.u_read.hand_last_q) + 1'b1);
  assign buffered = POS_W'(dut.u_read.ahead_samples_q) + (dut.u_read.fetch_f1_q ? POS_W'(2) : '0);
  assign next_buffered = !dut.read_entries_hand_valid_q ? '0 : dut.read_entries_fetch_active_q ? fetch_issued : hand_total;
  assign fetch_on_out = dut.u_read.out_active_q && dut.read_entries_fetch_active_q && !dut.read_entries_hand_valid_q;

  cbuf_inv_out_pos_a :
  assert property (@(posedge clk) !rst_n || !dut.u_read.out_active_q
                   || (dut.u_read.out_sample_q <= dut.u_read.out_last_q
                       && dut.u_read.out_last_q != '0
                       && ((dut.u_read.out_last_q + 1'b1) & dut.u_read.out_last_q) == '0));

  cbuf_inv_hand_size_a :
  assert property (@(posedge clk) !rst_n || !dut.read_entries_hand_valid_q
                   || (dut.u_read.hand_last_q != '0
                       && ((dut.u_read.hand_last_q + 1'b1) & dut.u_read.hand_last_q) == '0));

  cbuf_inv_buffer_out_a :
  assert property (@(posedge clk) !rst_n || !fetch_on_out
                   || (buffered == fetch_issued - out_taken && out_size == fetch_size));

  cbuf_inv_buffer_tail_a :
  assert property (@(posedge clk) !rst_n || !dut.u_read.out_active_q || fetch_on_out
                   || (buffered == out_left + next_buffered && out_left != '0));

  cbuf_inv_buffer_idle_a :
  assert property (@(posedge clk) !rst_n || dut.u_read.out_active_q
                   || (buffered == next_buffered
                       && (dut.read_entries_hand_valid_q || !dut.read_entries_fetch_active_q)));

  cbuf_inv_buffer_size_a :
  assert property (@(posedge clk) !rst_n || !(dut.read_entries_hand_valid_q && dut.read_entries_fetch_active_q)
                   || POS_W'(dut.u_read.hand_last_q) + 1'b1 == fetch_size);

  cbuf_inv_flight_a :
  assert property (@(posedge clk) !rst_n || !dut.u_read.fetch_f1_q || dut.cbuf_write_phase);

  cbuf_inv_even_a :
  assert property (@(posedge clk) !rst_n || !(fetch_on_out && dut.cbuf_read_phase)
                   || dut.u_read.ahead_samples_q >= 3'd2);

  cbuf_inv_odd_a :
  assert property (@(posedge clk) !rst_n || !(dut.read_entries_fetch_active_q && dut.cbuf_write_phase)
                   || dut.u_read.fetch_f1_q || dut.u_read.ahead_samples_q >= 3'd3
                   || fetch_issued == '0);

  cbuf_inv_odd_out_a :
  assert property (@(posedge clk) !rst_n || !(dut.u_read.out_active_q && dut.cbuf_write_phase)
                   || dut.u_read.ahead_samples_q != '0);

  // Pairs pushed and words read against the received counts
  logic [COUNT_W-1:0] fetch_stored;
  logic [COUNT_W-1:0] fetch_word_count;

  assign fetch_stored = COUNT_W'(stored_words[fetch_entry]);
  assign fetch_word_count = COUNT_W'(dut.u_read.fetch_word_q) < fetch_stored
      ? COUNT_W'(dut.u_read.fetch_word_q)
                                                                      : fetch_stored;

  cbuf_inv_fetched_a :
  assert property (@(posedge clk) !rst_n || !dut.read_entries_fetch_active_q
                   || fetched_q[fetch_entry]
                      == COUNT_W'(dut.u_read.fetch_group_q) * fetch_stored + fetch_word_count);

  // Advances still owed before a waiting chirp can start, which every
  // advance of the wait reduces by one
  logic [POS_W-1:0] gap_left;
  logic [POS_W-1:0] prime_left;
  logic [POS_W-1:0] owed;

  assign gap_left = dut.u_read.idle_q >= dut.u_read.hand_gap_q
      ? '0 : POS_W'(dut.u_read.hand_gap_q - dut.u_read.idle_q);
  assign prime_left = dut.u_read.ahead_samples_q != '0 ? '0 : dut.u_read.fetch_f1_q ? POS_W'(1)
                    : dut.cbuf_read_phase ? POS_W'(2) : POS_W'(3);
  logic [POS_W-1:0] queue_left;

  always_comb begin
    queue_left = '0;
    for (int position = 0; position < QUEUE_DEPTH; position++) begin
      logic [1:0] slot;
      slot = 2'((int'(dut.u_write.queue_head_q[0]) + position) % QUEUE_DEPTH);
      if (position < int'(dut.u_write.queue_count_q[0])
          && dut.u_write.queue_entry_q[0][slot] == dut.entries_head_entry) begin
        queue_left = POS_W'(2 * position) + (dut.cbuf_write_phase ? POS_W'(1) : POS_W'(2));
      end
    end
  end

  assign owed = queue_left + (dut.u_read.out_active_q
              ? out_left + (dut.read_entries_hand_valid_q
                            ? POS_W'(dut.u_read.hand_gap_q) + POS_W'(3) + hand_total : '0)
              : (dut.read_entries_hand_valid_q ? gap_left + prime_left + hand_total : '0));

  cbuf_inv_wait_a :
  assert property (@(posedge clk) !rst_n || !head_waiting
                   || POS_W'(wait_q) + owed <= POS_W'(PROGRESS_BOUND - 1));

  cbuf_inv_span_a :
  assert property (@(posedge clk) !rst_n || span <= PTR_W'(DEPTH));

  cbuf_inv_first_a :
  assert property (@(posedge clk) !rst_n || !any_member || !base_ok[oldest]
                   || base_off[oldest] == '0);

  cbuf_inv_empty_a :
  assert property (@(posedge clk) !rst_n || base_ok != '0 || span == '0);

  cbuf_inv_fetch_next_a :
  assert property (@(posedge clk) !rst_n || !(dut.read_entries_fetch_active_q && dut.u_entries.pending != '0)
                   || !base_ok[dut.entries_head_entry]
                   || dut.u_entries.entry_end_q[fetch_entry]
                       == dut.u_entries.entry_base_q[dut.entries_head_entry]);

  cbuf_inv_write_newest_a :
  assert property (@(posedge clk) !rst_n || !dut.u_write.write_active_q
                   || write_entry == newest_entry
                   || (dut.cbuf_open_align && align_entry == newest_entry
                       && write_entry == CBUF_ENTRY_W'(newest_entry - 1'b1)));

  for (genvar entry = 0; entry < CBUF_ENTRIES; entry++) begin : g_ring
    logic [CBUF_ENTRY_W-1:0] next_entry;
    assign next_entry = CBUF_ENTRY_W'(entry + 1);

    cbuf_inv_order_a :
    assert property (@(posedge clk) !rst_n || !base_ok[entry]
                     || (base_off[entry] <= span
                         && (!end_ok[entry]
                             || (base_off[entry] <= end_off[entry] && end_off[entry] <= span))));

    cbuf_inv_stored_a :
    assert property (@(posedge clk) !rst_n || !end_ok[entry] || dut.u_entries.entry_overrun_q[entry]
                     || stored_words[entry] <= {'0, held_words[entry]});

    cbuf_inv_entry_size_a :
    assert property (@(posedge clk) !rst_n || !owned_q[entry]
                     || (dut.u_entries.entry_rec_q[entry].log2n >= LOG2N_W'(1)
                         && dut.u_entries.entry_rec_q[entry].log2n <= LOG2N_W'(LOG2_NMAX)
                         && dut.u_entries.entry_rec_q[entry].samples
                            <= (SAMPLE_W'(1) << dut.u_entries.entry_rec_q[entry].log2n)
                         && (dut.u_entries.entry_overrun_q[entry]
                             || dut.u_entries.entry_received_q[entry][0]
                                 <= dut.u_entries.entry_rec_q[entry].samples)));

    cbuf_inv_unfetched_a :
    assert property (@(posedge clk) !rst_n || !owned_q[entry]
                     || (dut.read_entries_fetch_active_q && fetch_entry == CBUF_ENTRY_W'(entry))
                     || fetched_q[entry] == '0);

    cbuf_inv_pushed_a :
    assert property (@(posedge clk) !rst_n || !owned_q[entry]
                     || dut.u_entries.entry_overrun_q[entry]
                     || (timing_cbuf_open && timing_cbuf_open_entry == CBUF_ENTRY_W'(entry))
                     || pushed_q[entry]
                        == (dut.u_write.write_active_q && write_entry == CBUF_ENTRY_W'(entry)
                            ? COUNT_W'(dut.u_entries.entry_received_q[entry][0] >> 1)
                            : COUNT_W'(stored_words[entry])));

    cbuf_inv_overrun_empty_a :
    assert property (@(posedge clk) !rst_n || !end_ok[entry]
                     || !dut.u_entries.entry_overrun_q[entry]
                     || dut.u_entries.entry_end_q[entry] == dut.u_entries.entry_base_q[entry]);

    cbuf_inv_adjacent_a :
    assert property (@(posedge clk) !rst_n || !(pending_set[entry] && pending_set[next_entry]
                     && CBUF_ENTRY_W'(next_entry - dut.entries_head_entry) != '0)
                     || !end_ok[entry] || !base_ok[next_entry]
                     || dut.u_entries.entry_end_q[entry] == dut.u_entries.entry_base_q[next_entry]);

    cbuf_inv_last_a :
    assert property (@(posedge clk) !rst_n || !end_ok[entry]
                     || !(CBUF_ENTRY_W'(entry) == newest
                          || (CBUF_ENTRY_W'(entry + 1) == newest && member[next_entry]
                              && !base_ok[next_entry]))
                     || dut.u_entries.entry_end_q[entry] == dut.u_write.write_ptr_q);
  end

  cbuf_inv_close_reg_a :
  assert property (@(posedge clk) !rst_n || !timing_cbuf_close
                   || (owned_q[close_entry] && !awaiting_q[close_entry]
                       && !dut.u_entries.entry_fit_q[close_entry]
                       && !dut.u_entries.entry_closed_q[close_entry]
                       && ((dut.u_write.write_active_q && write_entry == close_entry)
                           || (dut.cbuf_open_align && align_entry == close_entry))));

  cbuf_inv_chirp_a :
  assert property (@(posedge clk) !rst_n || !chirp_live
                   || (owned_q[chirp_entry] && !awaiting_q[chirp_entry]
                       && !dut.u_entries.entry_fit_q[chirp_entry]
                       && !dut.u_entries.entry_closed_q[chirp_entry]
                       && chirp_entry == newest_entry
                       && ((dut.u_write.write_active_q && write_entry == chirp_entry)
                           || (dut.cbuf_open_align && align_entry == chirp_entry))));

  cbuf_inv_fetch_a :
  assert property (@(posedge clk) !rst_n || !dut.read_entries_fetch_active_q
                   || (owned_q[fetch_entry] && dut.u_entries.entry_closed_q[fetch_entry]
                       && dut.u_entries.entry_fit_q[fetch_entry]
                       && !dut.u_entries.entry_overrun_q[fetch_entry]
                       && !pending_set[fetch_entry]));

  cbuf_inv_write_a :
  assert property (@(posedge clk) !rst_n || !dut.u_write.write_active_q
                   || (owned_q[write_entry] && !dut.u_entries.entry_closed_q[write_entry]
                       && !dut.u_entries.entry_fit_q[write_entry]
                       && dut.u_entries.entry_overrun_q[write_entry]
                           == dut.u_write.write_overrun_q));

  cbuf_inv_hand_gap_a :
  assert property (@(posedge clk) !rst_n || !dut.read_entries_hand_valid_q
                   || (dut.u_read.hand_gap_q == hand_gap && dut.u_entries.last_valid_q
                       && dut.u_entries.last_log2n_q == dut.u_read.hand_log2n_q));

  cbuf_inv_last_size_a :
  assert property (@(posedge clk) !rst_n || dut.read_entries_hand_valid_q
                   || (dut.u_entries.last_valid_q == start_seen_q
                       && (!start_seen_q || dut.u_entries.last_log2n_q == start_log2n_q)));

  cbuf_inv_port_a :
  assert property (@(posedge clk) !rst_n || !in_chirp_q
                   || (dut.u_read.out_active_q ? dut.u_read.out_slot_q == chirp_slot_q
                       : (cbuf_be_valid && cbuf_be_sb.last && cbuf_be_sb.chirp_last
                          && cbuf_be_sb.slot == chirp_slot_q)));

  cbuf_inv_port_start_a :
  assert property (@(posedge clk) !rst_n || in_chirp_q || !dut.u_read.out_active_q
                   || (cbuf_be_valid && cbuf_be_sb.first && cbuf_be_sb.group == '0
                       && cbuf_be_sb.slot == dut.u_read.out_slot_q));

  cbuf_inv_port_slot_a :
  assert property (@(posedge clk) !rst_n || !(cbuf_be_valid && dut.u_read.out_active_q)
                   || cbuf_be_sb.slot == dut.u_read.out_slot_q);

  cbuf_inv_hand_slot_a :
  assert property (@(posedge clk) !rst_n || !dut.read_entries_hand_valid_q
                   || (cbuf_be_slot_valid[dut.u_read.hand_slot_q]
                       && !slot_done_q[dut.u_read.hand_slot_q]
                       && !(dut.u_read.out_active_q
                            && dut.u_read.out_slot_q == dut.u_read.hand_slot_q)
                       && !(cbuf_be_valid && cbuf_be_sb.slot == dut.u_read.hand_slot_q)));

  cbuf_inv_out_slot_a :
  assert property (@(posedge clk) !rst_n || !dut.u_read.out_active_q
                   || (cbuf_be_slot_valid[dut.u_read.out_slot_q]
                       && !slot_done_q[dut.u_read.out_slot_q]));

  cbuf_inv_pending_bound_a :
  assert property (@(posedge clk) !rst_n
                   || dut.u_entries.pending <= (CBUF_ENTRY_W + 1)'(CBUF_ENTRIES));

  cbuf_inv_register_a :
  assert property (@(posedge clk) !rst_n || !cbuf_be_valid
                   || (cbuf_be_sb.chirp_last == (cbuf_be_sb.group == CHANNEL_W'(N_GROUPS - 1))
                       && dut.u_read.out_active_q == !(cbuf_be_sb.last && cbuf_be_sb.chirp_last)));

  cbuf_inv_open_align_a :
  assert property (@(posedge clk) !rst_n || !dut.cbuf_open_align
                   || (owned_q[align_entry] && !dut.u_entries.entry_closed_q[align_entry]
                       && !dut.u_entries.entry_fit_q[align_entry] && !awaiting_q[align_entry]
                       && !dut.u_entries.entry_overrun_q[align_entry] && align_entry == newest_entry
                       && !(dut.u_write.write_active_q && write_entry == align_entry)));

  cbuf_inv_words_room_a :
  assert property (@(posedge clk) !rst_n || !dut.u_write.write_active_q
                   || dut.u_write.write_words_q <= dut.u_write.room_q);

  // Overrun side on the tags, one cycle ahead of the write side at
  // COND_DELAY = 2. Its registers hold the write side's next values.
  logic             write_active_next;
  logic             write_overrun_next;
  logic [PTR_W-1:0] write_words_next;
  logic [PTR_W-1:0] write_live_room;

  assign write_active_next  = dut.cbuf_open_align || (dut.u_write.write_active_q && !dut.write_entries_end);
  assign write_overrun_next = dut.write_entries_overrun_now || (!dut.cbuf_open_align && dut.u_write.write_overrun_q);
  assign write_words_next   = dut.write_entries_overrun_now ? '0
                            : dut.cbuf_open_align ? dut.u_write.beat_words
                            : dut.u_write.beat_words > dut.u_write.write_words_q
                                ? dut.u_write.beat_words
                            : dut.u_write.write_words_q;
  assign write_live_room    = dut.cbuf_open_align
      ? dut.u_write.room_q - dut.u_write.closing_words : dut.u_write.room_q;

  cbuf_inv_early_state_a :
  assert property (@(posedge clk) !rst_n
                   || (dut.u_write.early_ptr_q == dut.write_entries_ptr_next
                       && dut.u_write.early_active_q == write_active_next
                       && dut.u_write.early_overrun_q == write_overrun_next
                       && dut.u_write.early_words_q == write_words_next));

  cbuf_inv_early_tag_a :
  assert property (@(posedge clk) !rst_n
                   || (dut.u_write.tag_store_q[0] == tag_q[0][0].store
                       && dut.u_write.tag_pair_q[0] == PTR_W'(tag_q[0][0].index >> 1)));

  cbuf_inv_early_room_a :
  assert property (@(posedge clk) !rst_n
                   || {1'b0, dut.u_write.early_room_q}
                       + {1'b0, dut.u_write.early_ptr_q - dut.u_write.free_ptr_q}
                      <= (PTR_W + 1)'(DEPTH));

  cbuf_inv_overrun_live_a :
  assert property (@(posedge clk) !rst_n || !dut.u_write.overrun_align
                   || (dut.write_entries_beat_live && !dut.u_write.live_overrun));

  cbuf_inv_beat_fits_a :
  assert property (@(posedge clk) !rst_n || dut.u_write.overrun_align || !dut.write_entries_beat_live
                   || dut.u_write.live_overrun
                   || !dut.write_entries_beat_valid[0] || dut.u_write.beat_pair[0] < write_live_room);

`endif

  // ==========================================================================
  // Properties proved without a bound
  // ==========================================================================

`ifndef CBUF_BOUNDED

  // Ring order and words held
  cbuf_room_a :
  assert property (@(posedge clk) !rst_n
                   || {1'b0, dut.u_write.room_q}
                       + {1'b0, dut.u_write.write_ptr_q - dut.u_write.free_ptr_q}
                      <= (PTR_W + 1)'(DEPTH));

  cbuf_words_held_a :
  assert property (@(posedge clk) !rst_n
                   || {1'b0, dut.u_write.write_ptr_q - dut.u_write.free_ptr_q}
                      + (dut.u_write.write_active_q ? {1'b0, dut.u_write.write_words_q} : '0)
                      <= (PTR_W + 1)'(DEPTH));

  cbuf_open_at_pointer_a :
  assert property (@(posedge clk) !rst_n || !dut.u_write.write_active_q
                   || dut.u_entries.entry_base_q[dut.write_entries_entry_q] == dut.u_write.write_ptr_q);

  cbuf_read_at_free_pointer_a :
  assert property (@(posedge clk) !rst_n || !dut.entries_read_start
                   || dut.u_entries.entry_base_q[dut.entries_head_entry] == dut.u_write.free_ptr_q);

  cbuf_pair_in_room_a :
  assert property (@(posedge clk) !rst_n || !dut.u_write.queue_push[0]
                   || !dut.u_write.write_active_q
                   || {1'b0, dut.u_write.pair_addr[0] - dut.u_write.write_ptr_q[ADDR_W-1:0]}
                       < dut.u_write.room_q);

  cbuf_read_in_room_a :
  assert property (@(posedge clk) !rst_n || !word_read
                   || {1'b0, dut.read_ram_addr
                             - dut.u_entries.entry_base_q[dut.read_entries_fetch_entry_q][ADDR_W-1:0]}
                      < dut.u_entries.entry_end_q[dut.read_entries_fetch_entry_q]
                        - dut.u_entries.entry_base_q[dut.read_entries_fetch_entry_q]);

  // Overrun leaves the pointer at the chirp's start
  cbuf_overrun_holds_nothing_a :
  assert property (@(posedge clk) !rst_n || !dut.u_write.write_overrun_q
                   || dut.u_write.write_words_q == '0);

  cbuf_overrun_pointer_a :
  assert property (@(posedge clk) !rst_n || !(dut.write_entries_end && dut.u_write.write_overrun_q)
                   || dut.write_entries_ptr_next == dut.u_entries.entry_base_q[dut.write_entries_entry_q]);

  // Nothing read twice or skipped
  cbuf_pair_order_a :
  assert property (@(posedge clk) !rst_n || !(dut.write_entries_beat_accept[0] && dut.u_write.beat_odd[0])
                   || (dut.u_write.half_valid_q[0]
                       && {1'b0, dut.u_write.half_pair_q[0]} == dut.u_write.beat_pair[0]));

  cbuf_read_once_a :
  assert property (@(posedge clk) !rst_n || !dut.read_fetch_done
                   || fetched_final == COUNT_W'(READS_PER_PAIR) * pushed_q[dut.read_entries_fetch_entry_q]);

  // Entries used in order and freed exactly once
  cbuf_open_in_order_a :
  assert property (@(posedge clk) !rst_n || !timing_cbuf_open
                   || (timing_cbuf_open_entry == dut.u_entries.alloc_q[CBUF_ENTRY_W-1:0]
                       && !owned_q[timing_cbuf_open_entry]));

  cbuf_used_owned_a :
  assert property (@(posedge clk) !rst_n || dut.u_entries.entry_used_q == owned_q);

  cbuf_release_once_a :
  assert property (@(posedge clk) !rst_n || (dut.u_entries.entry_release & ~owned_q) == '0);

  cbuf_fit_once_a :
  assert property (@(posedge clk) !rst_n || !est_cbuf_fit_valid
                   || (owned_q[est_cbuf_fit_entry]
                       && !dut.u_entries.entry_fit_q[est_cbuf_fit_entry]));

  cbuf_read_closed_a :
  assert property (@(posedge clk) !rst_n || !dut.entries_read_start
                   || (owned_q[dut.entries_head_entry] && dut.u_entries.entry_closed_q[dut.entries_head_entry]
                       && !dut.u_entries.entry_overrun_q[dut.entries_head_entry]));

  cbuf_fetch_owned_a :
  assert property (@(posedge clk) !rst_n || !dut.read_entries_fetch_active_q || owned_q[dut.read_entries_fetch_entry_q]);

  cbuf_close_names_open_a :
  assert property (@(posedge clk) !rst_n || !dut.cbuf_write_close_align
                   || (dut.u_write.write_active_q
                       && dut.write_entries_entry_q == dut.close_entry_delay_q[1]));

  // Read-ahead and the size gap
  cbuf_ahead_bound_a :
  assert property (@(posedge clk) !rst_n || dut.u_read.ahead_samples_q <= 3'd4);

  cbuf_ahead_underflow_a :
  assert property (@(posedge clk) !rst_n || !(be_en && dut.u_read.out_active_q)
                   || dut.u_read.ahead_samples_q != '0);

  cbuf_size_gap_a :
  assert property (@(posedge clk) !rst_n || !out_start_now || dut.u_read.idle_q == '1
                   || dut.u_read.idle_q >= hand_gap);

  // Slots
  cbuf_slot_take_free_a :
  assert property (@(posedge clk) !rst_n || !dut.entries_read_start || !cbuf_be_slot_valid[dut.entries_read_free_slot]);

  cbuf_block_slot_valid_a :
  assert property (@(posedge clk) !rst_n || !cbuf_be_valid || cbuf_be_slot_valid[cbuf_be_sb.slot]);

  cbuf_block_slot_open_a :
  assert property (@(posedge clk) !rst_n || !cbuf_be_valid || !slot_done_q[cbuf_be_sb.slot]);

  cbuf_chirp_one_slot_a :
  assert property (@(posedge clk) !rst_n || !(cbuf_be_valid && in_chirp_q)
                   || cbuf_be_sb.slot == chirp_slot_q);

  cbuf_done_slot_valid_a :
  assert property (@(posedge clk) !rst_n || (slot_done_q & ~cbuf_be_slot_valid) == '0);

  // Progress: a closed and decided chirp with a free slot starts within
  // PROGRESS_BOUND advances
  cbuf_progress_a :
  assert property (@(posedge clk) !rst_n || wait_q < WAIT_W'(PROGRESS_BOUND));

`else

  // ==========================================================================
  // Properties proved to the depth of the bounded task
  // ==========================================================================

  cbuf_queue_overflow_a :
  assert property (@(posedge clk) !rst_n || !dut.u_write.queue_push[0] || dut.write_ram_queue_pop[0]
                   || dut.u_write.queue_count_q[0] != 2'(QUEUE_DEPTH));

  cbuf_write_free_word_a :
  assert property (@(posedge clk) !rst_n || !dut.write_ram_queue_pop[0] || write_offset >= older_words);

  cbuf_read_after_write_a :
  assert property (@(posedge clk) !rst_n || !word_read || !queued_here);

`endif

endmodule
