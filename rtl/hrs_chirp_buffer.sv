// ----------------------------------------------------------------------------
// hrs_chirp_buffer.sv : chirp sample pool, entries and back-end slots
// ----------------------------------------------------------------------------

module hrs_chirp_buffer
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_STREAMS = 4,
    parameter int N_LANES = 2,
    parameter int LOG2_NMAX = 11,
    parameter bit HAS_ESTIMATOR = 1'b1,
    parameter int COND_DELAY = COND_LATENCY
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic             [   N_STREAMS-1:0]               cond_cbuf_valid,
    input  hrs_cond_sample_t [   N_STREAMS-1:0][REF_LANE-1:0] cond_cbuf_data,
    input  logic             [   N_STREAMS-1:0][REF_LANE-1:0] cond_cbuf_clip,
    input  hrs_beat_tag_t    [   N_STREAMS-1:0]               cond_cbuf_tag,
    input  hrs_beat_tag_t    [   N_STREAMS-1:0]               timing_cbuf_tag,
    input  logic                                              timing_cbuf_open,
    input  logic             [CBUF_ENTRY_W-1:0]               timing_cbuf_open_entry,
    input  hrs_chirp_rec_t                                    timing_cbuf_open_rec,
    input  hrs_coef_t                                         timing_cbuf_open_coef,
    input  logic                                              timing_cbuf_close,
    input  logic             [CBUF_ENTRY_W-1:0]               timing_cbuf_close_entry,
    input  hrs_chirp_flags_t                                  timing_cbuf_close_flags,
    output logic                                              cbuf_timing_free,
    output logic             [CBUF_ENTRY_W-1:0]               cbuf_timing_free_entry,
    output logic                                              cbuf_timing_overrun,
    input  logic                                              est_cbuf_fit_valid,
    input  logic             [CBUF_ENTRY_W-1:0]               est_cbuf_fit_entry,
    input  hrs_fit_status_t                                   est_cbuf_fit,
    input  hrs_coef_t                                         est_cbuf_coef,
    input  logic                                              be_en,
    output logic                                              cbuf_be_valid,
    output hrs_cond_sample_t [     N_LANES-1:0]               cbuf_be_data,
    output logic             [     N_LANES-1:0]               cbuf_be_clip,
    output hrs_block_sb_t                                     cbuf_be_sb,
    output hrs_slot_t        [     N_SLOTS-1:0]               cbuf_be_slots,
    output logic             [     N_SLOTS-1:0]               cbuf_be_slot_valid,
    input  logic                                              dma_cbuf_release,
    input  logic             [      SLOT_W-1:0]               dma_cbuf_release_slot,
    output logic             [             2:0]               cbuf_regs_entries_used,
    output logic             [             1:0]               cbuf_regs_window_busy,
    output logic             [             1:0]               cbuf_regs_basis_busy,
    output logic                                              cbuf_regs_be_busy
);

  localparam int DEPTH = 2 ** LOG2_NMAX;
  localparam int ADDR_W = LOG2_NMAX;
  localparam int PTR_W = LOG2_NMAX + 1;
  localparam int WORD_W = $bits(hrs_cbuf_word_t);
  localparam int PAIR_W = 2 * WORD_W;
  localparam int RX_LANES = REF_LANE;
  localparam int N_GROUPS = N_CHANNELS / N_LANES;
  localparam int GROUP_W = N_GROUPS > 1 ? $clog2(N_GROUPS) : 1;
  localparam int QUEUE_DEPTH = 3;
  localparam int QUEUE_W = 2;
  localparam int AHEAD_SAMPLES = 4;
  localparam int AHEAD_W = 3;
  localparam int ALIGN_DELAY = COND_DELAY - 1;
  localparam int PEAK_STAGES = 4;
  localparam int CLOSE_DELAY = COND_DELAY + PEAK_STAGES;
  localparam int PEAK_W = W_COND - 1;
  localparam int BITLEN_W = $clog2(PEAK_W + 1);
  localparam int GAP_W = LOG2_NMAX + 2;
  localparam int USED_W = 3;

  if (N_CHANNELS != RX_LANES * N_STREAMS || N_CHANNELS % N_LANES != 0
      || RX_LANES % N_LANES != 0 || LOG2_NMAX > MAX_LOG2N || ALIGN_DELAY < 1) begin : g_bad_build
    $error(
        "hrs_chirp_buffer: %0d channels, %0d streams, %0d lanes, LOG2_NMAX %0d do not fit",
        N_CHANNELS,
        N_STREAMS,
        N_LANES,
        LOG2_NMAX
    );
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Conditioner outputs are saturated symmetrically, so the top bit of the
  // magnitude is always clear.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PEAK_W-1:0] magnitude(input logic signed [W_COND-1:0] value);
    logic signed [W_COND-1:0] absolute;
    absolute = value < 0 ? -value : value;
    return absolute[PEAK_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PEAK_W-1:0] larger(input logic [PEAK_W-1:0] a,
                                               input logic [PEAK_W-1:0] b);
    return a > b ? a : b;
  endfunction

  function automatic logic [QUEUE_W-1:0] queue_next(input logic [QUEUE_W-1:0] position);
    return position == QUEUE_W'(QUEUE_DEPTH - 1) ? '0 : position + QUEUE_W'(1);
  endfunction

  // ==========================================================================
  // Cycle parity
  // ==========================================================================

  // Even cycles read the RAMs, odd cycles write them
  logic phase_q;
  logic read_phase;
  logic write_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign read_phase  = !phase_q;
  assign write_phase = phase_q;

  // ==========================================================================
  // Open and close, aligned with the beats
  // ==========================================================================

  // Chirp timing opens and closes a chirp one cycle after the cycle whose
  // beats it tags first or last, and the beats take COND_DELAY cycles
  // through the conditioner (COND_LATENCY, shorter only in the proof). The
  // write side therefore switches chirps ALIGN_DELAY cycles after the open
  // and close, and the entry is closed after the peak stages as well.
  logic [   ALIGN_DELAY:1]                   open_delay_q;
  logic [   ALIGN_DELAY:1][CBUF_ENTRY_W-1:0] open_entry_delay_q;
  logic [   CLOSE_DELAY:1]                   close_delay_q;
  logic [   CLOSE_DELAY:1][CBUF_ENTRY_W-1:0] close_entry_delay_q;
  logic                                      open_align;
  logic [CBUF_ENTRY_W-1:0]                   open_align_entry;
  logic                                      close_align;
  logic                                      close_final;
  logic [CBUF_ENTRY_W-1:0]                   close_final_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_delay_q  <= '0;
      close_delay_q <= '0;
    end else begin
      open_delay_q[1]  <= timing_cbuf_open;
      close_delay_q[1] <= timing_cbuf_close;
      for (int stage = 2; stage <= ALIGN_DELAY; stage++) begin
        open_delay_q[stage] <= open_delay_q[stage-1];
      end
      for (int stage = 2; stage <= CLOSE_DELAY; stage++) begin
        close_delay_q[stage] <= close_delay_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    open_entry_delay_q[1]  <= timing_cbuf_open_entry;
    close_entry_delay_q[1] <= timing_cbuf_close_entry;
    for (int stage = 2; stage <= ALIGN_DELAY; stage++) begin
      open_entry_delay_q[stage] <= open_entry_delay_q[stage-1];
    end
    for (int stage = 2; stage <= CLOSE_DELAY; stage++) begin
      close_entry_delay_q[stage] <= close_entry_delay_q[stage-1];
    end
  end

  assign open_align        = open_delay_q[ALIGN_DELAY];
  assign open_align_entry  = open_entry_delay_q[ALIGN_DELAY];
  assign close_align       = close_delay_q[ALIGN_DELAY];
  assign close_final       = close_delay_q[CLOSE_DELAY];
  assign close_final_entry = close_entry_delay_q[CLOSE_DELAY];

  // ==========================================================================
  // Entry state
  // ==========================================================================

  logic             [CBUF_ENTRIES-1:0]                              entry_used_q;
  logic             [CBUF_ENTRIES-1:0]                              entry_closed_q;
  logic             [CBUF_ENTRIES-1:0]                              entry_fit_q;
  logic             [CBUF_ENTRIES-1:0]                              entry_overrun_q;
  hrs_chirp_rec_t   [CBUF_ENTRIES-1:0]                              entry_rec_q;
  hrs_chirp_flags_t [CBUF_ENTRIES-1:0]                              entry_flags_q;
  hrs_coef_t        [CBUF_ENTRIES-1:0]                              entry_coef_q;
  hrs_fit_status_t  [CBUF_ENTRIES-1:0]                              entry_fit_status_q;
  logic             [CBUF_ENTRIES-1:0][   PEAK_W-1:0]               entry_peak_q;
  logic             [CBUF_ENTRIES-1:0][N_STREAMS-1:0][SAMPLE_W-1:0] entry_received_q;
  logic             [CBUF_ENTRIES-1:0][    PTR_W-1:0]               entry_base_q;
  logic             [CBUF_ENTRIES-1:0][    PTR_W-1:0]               entry_end_q;
  logic             [CBUF_ENTRIES-1:0]                              entry_release;

  // Entries are taken in open order and read or skipped in the same order
  logic             [  CBUF_ENTRY_W:0]                              alloc_q;
  logic             [  CBUF_ENTRY_W:0]                              head_q;
  logic             [  CBUF_ENTRY_W:0]                              pending;
  logic             [  CBUF_ENTRY_W:0]                              pending_after_open;
  logic             [CBUF_ENTRY_W-1:0]                              offer_entry;
  logic             [CBUF_ENTRY_W-1:0]                              head_entry;
  logic                                                             head_skip;

  assign pending = alloc_q - head_q;
  assign pending_after_open = pending + (CBUF_ENTRY_W + 1)'(timing_cbuf_open);
  assign head_entry = head_q[CBUF_ENTRY_W-1:0];

  // The entry named by an open in this cycle is no longer offered, because
  // chirp timing may open the next chirp in the same cycle. An entry freed
  // early by an overrun is offered only once the reader has passed it.
  assign offer_entry = alloc_q[CBUF_ENTRY_W-1:0] + CBUF_ENTRY_W'(timing_cbuf_open);
  assign cbuf_timing_free_entry = offer_entry;
  assign cbuf_timing_free = !entry_used_q[offer_entry]
                          && pending_after_open < (CBUF_ENTRY_W + 1)'(CBUF_ENTRIES);

  assign head_skip = pending != '0 && entry_overrun_q[head_entry];

  // ==========================================================================
  // Write side: chirp position in the ring
  // ==========================================================================

  // The open chirp starts at write_ptr_q and may grow until it would reach
  // free_ptr_q, the oldest word still held. Pointers carry a wrap bit. The
  // room follows the free pointer a cycle late, which keeps the back-end
  // enable out of the room arithmetic and only ever errs on the safe side.
  logic                               write_active_q;
  logic [CBUF_ENTRY_W-1:0]            write_entry_q;
  logic                               write_overrun_q;
  logic [       PTR_W-1:0]            write_words_q;
  logic [       PTR_W-1:0]            write_ptr_q;
  logic [       PTR_W-1:0]            free_ptr_q;
  logic [       PTR_W-1:0]            room_q;

  logic                               write_end;
  logic [       PTR_W-1:0]            closing_words;
  logic [       PTR_W-1:0]            write_ptr_next;
  logic [       PTR_W-1:0]            free_ptr_next;
  logic                               beat_live;
  logic [CBUF_ENTRY_W-1:0]            beat_entry;
  logic                               live_overrun;
  logic [   N_STREAMS-1:0]            beat_valid;
  logic [   N_STREAMS-1:0][PTR_W-1:0] beat_pair;
  logic [   N_STREAMS-1:0]            beat_odd;
  logic [   N_STREAMS-1:0]            beat_accept;
  logic                               overrun_now;
  logic                               overrun_align;
  logic [       PTR_W-1:0]            beat_words;
  logic                               fetch_done;
  logic [CBUF_ENTRY_W-1:0]            fetch_entry_q;
  logic [       PTR_W-1:0]            fetch_end_q;

  // A close that reaches the write side ends the open chirp. An open with
  // no close before it ends it too, so a missing close cannot merge two
  // chirps.
  assign write_end      = write_active_q && (close_align || open_align);
  assign closing_words  = write_end && !write_overrun_q ? write_words_q : '0;
  assign write_ptr_next = write_ptr_q + closing_words;
  assign free_ptr_next  = fetch_done ? fetch_end_q : free_ptr_q;

  // Beats of the cycle of an open belong to the new chirp
  assign beat_live      = open_align || (write_active_q && !close_align);
  assign beat_entry     = open_align ? open_align_entry : write_entry_q;
  assign live_overrun   = !open_align && write_overrun_q;

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      beat_valid[stream] = cond_cbuf_valid[stream] && cond_cbuf_tag[stream].store;
      beat_pair[stream]  = PTR_W'(cond_cbuf_tag[stream].index >> 1);
      beat_odd[stream]   = cond_cbuf_tag[stream].index[0];
    end
  end

  // The overrun was decided on the same beats' tags COND_DELAY cycles
  // earlier and reaches this side through a delay line. That decision used
  // a room no larger than this one, so every beat it leaves alone fits and
  // no second compare is needed here.
  assign overrun_now = beat_live && !live_overrun && overrun_align;

  // Words the beats reach, taken before the overrun decision so that the
  // compare does not lead the maximum. An overrun clears the count anyway.
  localparam int STREAM_SLOTS = 1 << $clog2(N_STREAMS);

  always_comb begin
    logic [STREAM_SLOTS-1:0][PTR_W-1:0] reach;
    reach = '0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      beat_accept[stream] = beat_valid[stream] && beat_live && !live_overrun && !overrun_now;
      if (beat_valid[stream] && beat_live && !live_overrun) begin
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
      write_active_q      <= 1'b0;
      write_entry_q       <= '0;
      write_overrun_q     <= 1'b0;
      write_words_q       <= '0;
      write_ptr_q         <= '0;
      free_ptr_q          <= '0;
      room_q              <= PTR_W'(DEPTH);
    end else begin
      write_ptr_q         <= write_ptr_next;
      free_ptr_q          <= free_ptr_next;
      room_q              <= PTR_W'(DEPTH) - (write_ptr_next - free_ptr_q);
      if (open_align) begin
        write_active_q  <= 1'b1;
        write_entry_q   <= open_align_entry;
        write_overrun_q <= overrun_now;
        write_words_q   <= overrun_now ? '0 : beat_words;
      end else begin
        if (write_end) begin
          write_active_q <= 1'b0;
        end
        if (overrun_now) begin
          write_overrun_q <= 1'b1;
          write_words_q   <= '0;
        end else if (beat_words > write_words_q) begin
          write_words_q <= beat_words;
        end
      end
    end
  end

  // ==========================================================================
  // Write side: pair collectors and write queues
  // ==========================================================================

  logic           [N_STREAMS-1:0]                                                half_valid_q;
  hrs_cbuf_word_t [N_STREAMS-1:0][   RX_LANES-1:0]                               half_word_q;
  logic           [N_STREAMS-1:0][     ADDR_W-1:0]                               half_pair_q;
  logic           [N_STREAMS-1:0]                                                push_flush;
  logic           [N_STREAMS-1:0]                                                queue_push;
  logic           [N_STREAMS-1:0]                                                queue_load;
  logic           [N_STREAMS-1:0]                                                queue_pop;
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
      push_flush[stream] = write_end && !write_overrun_q && half_valid_q[stream];
      queue_push[stream] = push_flush[stream] || (beat_accept[stream] && beat_odd[stream]);
      queue_pop[stream] = write_phase && queue_count_q[stream] != '0;
      queue_tail[stream] = QUEUE_W'((int'(queue_head_q[stream]) + int'(queue_count_q[stream]))
                                    % QUEUE_DEPTH);
      // The tail slot takes every stored odd beat, accepted or not, so the
      // overrun decision does not reach the data enables. It is never the
      // head of a full queue.
      queue_load[stream] = (push_flush[stream] || (beat_valid[stream] && beat_odd[stream]))
                         && (queue_count_q[stream] != QUEUE_W'(QUEUE_DEPTH) || queue_pop[stream]);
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
        if (beat_accept[stream] && !beat_odd[stream]) begin
          half_valid_q[stream] <= 1'b1;
        end else if (queue_push[stream] || overrun_now) begin
          half_valid_q[stream] <= 1'b0;
        end
        if (queue_pop[stream]) begin
          queue_head_q[stream] <= queue_next(queue_head_q[stream]);
        end
        queue_count_q[stream] <= queue_count_q[stream] + QUEUE_W'(queue_push[stream])
                               - QUEUE_W'(queue_pop[stream]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (beat_valid[stream] && !beat_odd[stream]) begin
        half_pair_q[stream] <= ADDR_W'(beat_pair[stream]);
        for (int lane = 0; lane < RX_LANES; lane++) begin
          half_word_q[stream][lane].clip <= cond_cbuf_clip[stream][lane];
          half_word_q[stream][lane].q    <= cond_cbuf_data[stream][lane].q;
          half_word_q[stream][lane].i    <= cond_cbuf_data[stream][lane].i;
        end
      end
      if (queue_load[stream]) begin
        queue_addr_q[stream][queue_tail[stream]]  <= pair_addr[stream];
        queue_entry_q[stream][queue_tail[stream]] <= write_entry_q;
        queue_data_q[stream][queue_tail[stream]]  <= pair_data[stream];
      end
    end
  end

  // ==========================================================================
  // Chirp peak
  // ==========================================================================

  // Stage p1: larger of I and Q per lane, clipped samples counting as zero
  logic [   N_STREAMS-1:0][RX_LANES-1:0][PEAK_W-1:0] peak_lane_p1;
  logic [   N_STREAMS-1:0]                           peak_valid_p1;
  logic [CBUF_ENTRY_W-1:0]                           peak_entry_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_valid_p1 <= '0;
    end else begin
      peak_valid_p1 <= beat_accept;
    end
  end

  always_ff @(posedge clk) begin
    peak_entry_p1 <= beat_entry;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (beat_valid[stream]) begin
        for (int lane = 0; lane < RX_LANES; lane++) begin
          peak_lane_p1[stream][lane] <= cond_cbuf_clip[stream][lane] ? '0 : larger(
              magnitude(cond_cbuf_data[stream][lane].i), magnitude(cond_cbuf_data[stream][lane].q));
        end
      end
    end
  end

  // Stage p2: largest lane per stream
  localparam int LANE_SLOTS = 1 << $clog2(RX_LANES);

  logic [   N_STREAMS-1:0][PEAK_W-1:0] peak_stream_p2;
  logic [   N_STREAMS-1:0]             peak_valid_p2;
  logic [CBUF_ENTRY_W-1:0]             peak_entry_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_valid_p2 <= '0;
    end else begin
      peak_valid_p2 <= peak_valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    peak_entry_p2 <= peak_entry_p1;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (peak_valid_p1[stream]) begin
        logic [LANE_SLOTS-1:0][PEAK_W-1:0] level;
        level = '0;
        for (int lane = 0; lane < RX_LANES; lane++) begin
          level[lane] = peak_lane_p1[stream][lane];
        end
        for (int width = LANE_SLOTS / 2; width >= 1; width /= 2) begin
          for (int index = 0; index < width; index++) begin
            level[index] = larger(level[2*index], level[2*index+1]);
          end
        end
        peak_stream_p2[stream] <= level[0];
      end
    end
  end

  // Stage p3: largest stream, then folded into the entry peak in stage p4
  logic [      PEAK_W-1:0] peak_level_p3;
  logic                    peak_valid_p3;
  logic [CBUF_ENTRY_W-1:0] peak_entry_p3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_valid_p3 <= 1'b0;
    end else begin
      peak_valid_p3 <= |peak_valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    logic [STREAM_SLOTS-1:0][PEAK_W-1:0] level;
    level = '0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      level[stream] = peak_valid_p2[stream] ? peak_stream_p2[stream] : '0;
    end
    for (int width = STREAM_SLOTS / 2; width >= 1; width /= 2) begin
      for (int index = 0; index < width; index++) begin
        level[index] = larger(level[2*index], level[2*index+1]);
      end
    end
    if (|peak_valid_p2) begin
      peak_level_p3 <= level[0];
      peak_entry_p3 <= peak_entry_p2;
    end
  end

  // ==========================================================================
  // Entry records
  // ==========================================================================

  hrs_fit_status_t seed_fit;

  always_comb begin
    seed_fit = '0;
    seed_fit.decision = FIT_SEED;
  end

  for (genvar entry = 0; entry < CBUF_ENTRIES; entry++) begin : g_entry
    logic opening;
    logic closing;
    logic fitting;
    logic overrunning;
    logic writing;

    assign opening = timing_cbuf_open && timing_cbuf_open_entry == CBUF_ENTRY_W'(entry);
    assign closing = close_final && close_final_entry == CBUF_ENTRY_W'(entry);
    assign fitting = HAS_ESTIMATOR && est_cbuf_fit_valid
                   && est_cbuf_fit_entry == CBUF_ENTRY_W'(entry);
    assign overrunning = overrun_now && beat_entry == CBUF_ENTRY_W'(entry);
    assign writing = beat_live && beat_entry == CBUF_ENTRY_W'(entry);

    // An overrun chirp holds no room, so its entry goes with its decision.
    // It waits for its own close as well, because a close still in the delay
    // line would otherwise mark the entry's next chirp closed.
    assign entry_release[entry] = (fetch_done && fetch_entry_q == CBUF_ENTRY_W'(entry))
        || (entry_used_q[entry] && entry_overrun_q[entry] && entry_fit_q[entry]
            && entry_closed_q[entry]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_used_q[entry]    <= 1'b0;
        entry_closed_q[entry]  <= 1'b0;
        entry_fit_q[entry]     <= 1'b0;
        entry_overrun_q[entry] <= 1'b0;
      end else if (opening) begin
        entry_used_q[entry]    <= 1'b1;
        entry_closed_q[entry]  <= 1'b0;
        entry_fit_q[entry]     <= !HAS_ESTIMATOR;
        entry_overrun_q[entry] <= 1'b0;
      end else begin
        if (entry_release[entry]) begin
          entry_used_q[entry] <= 1'b0;
        end
        if (closing) begin
          entry_closed_q[entry] <= 1'b1;
        end
        if (fitting) begin
          entry_fit_q[entry] <= 1'b1;
        end
        if (overrunning) begin
          entry_overrun_q[entry] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (opening) begin
        entry_rec_q[entry]        <= timing_cbuf_open_rec;
        entry_fit_status_q[entry] <= seed_fit;
        entry_peak_q[entry]       <= '0;
        entry_received_q[entry]   <= '0;
        if (!HAS_ESTIMATOR) begin
          entry_coef_q[entry] <= timing_cbuf_open_coef;
        end
      end else begin
        if (fitting) begin
          entry_fit_status_q[entry] <= est_cbuf_fit;
          entry_coef_q[entry]       <= est_cbuf_coef;
        end
        if (peak_valid_p3 && peak_entry_p3 == CBUF_ENTRY_W'(entry)) begin
          entry_peak_q[entry] <= larger(entry_peak_q[entry], peak_level_p3);
        end
        for (int stream = 0; stream < N_STREAMS; stream++) begin
          if (writing && beat_accept[stream]) begin
            entry_received_q[entry][stream] <= SAMPLE_W'(cond_cbuf_tag[stream].index) + 1'b1;
          end
        end
      end
      if (timing_cbuf_close && timing_cbuf_close_entry == CBUF_ENTRY_W'(entry)) begin
        entry_flags_q[entry] <= timing_cbuf_close_flags;
      end
      if (open_align && open_align_entry == CBUF_ENTRY_W'(entry)) begin
        entry_base_q[entry] <= write_ptr_next;
      end
      if (write_end && write_entry_q == CBUF_ENTRY_W'(entry)) begin
        entry_end_q[entry] <= write_ptr_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
    end else if (timing_cbuf_open) begin
      alloc_q <= alloc_q + 1'b1;
    end
  end

  // ==========================================================================
  // Read start
  // ==========================================================================

  logic                          read_start;
  logic                          head_ready;
  logic                          fetch_active_q;
  logic                          hand_valid_q;
  logic           [  SLOT_W-1:0] free_slot;
  logic                          slot_available;
  hrs_slot_t      [ N_SLOTS-1:0] slot_q;
  logic           [ N_SLOTS-1:0] slot_valid_q;
  hrs_chirp_rec_t                head_rec;
  logic           [BITLEN_W-1:0] head_bitlen;
  logic signed    [   W_EXP-1:0] head_exp;
  logic           [ LOG2N_W-1:0] last_log2n_q;
  logic                          last_valid_q;
  logic           [   PTR_W-1:0] head_size;
  logic           [   PTR_W-1:0] last_size;
  logic           [   GAP_W-1:0] head_gap;

  assign head_rec = entry_rec_q[head_entry];
  assign head_ready = pending != '0 && !entry_overrun_q[head_entry] && entry_closed_q[head_entry]
                    && entry_fit_q[head_entry];
  // A chirp is read only once none of its pairs waits in a write queue. Its
  // close reaches the entry well after its last pair in normal operation, so
  // this holds by timing alone, and the check keeps it true by construction.
  logic head_queued;

  always_comb begin
    head_queued = 1'b0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      for (int position = 0; position < QUEUE_DEPTH; position++) begin
        queue_held[stream][position] = QUEUE_W'((position + QUEUE_DEPTH - int'(queue_head_q[stream]))
                                                % QUEUE_DEPTH) < queue_count_q[stream];
        if (queue_held[stream][position] && queue_entry_q[stream][position] == head_entry) begin
          head_queued = 1'b1;
        end
      end
    end
  end

  assign read_start = head_ready && slot_available && !fetch_active_q && !hand_valid_q
                    && !head_queued;

  always_comb begin
    slot_available = 1'b0;
    free_slot = '0;
    for (int slot = N_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        slot_available = 1'b1;
        free_slot = SLOT_W'(slot);
      end
    end
  end

  // Chirp exponent from the entry peak
  always_comb begin
    head_bitlen = '0;
    for (int position = 0; position < PEAK_W; position++) begin
      if (entry_peak_q[head_entry][position]) begin
        head_bitlen = BITLEN_W'(position + 1);
      end
    end
    head_exp = W_EXP'(signed'({1'b0, head_bitlen})) - W_EXP'(W_MANT);
  end

  // Gap behind a larger chirp, 3 (N1 - N2) advances
  assign head_size = PTR_W'(1) << head_rec.log2n;
  assign last_size = PTR_W'(1) << last_log2n_q;

  always_comb begin
    logic [GAP_W-1:0] difference;
    difference = GAP_W'(last_size - head_size);
    head_gap   = last_valid_q && last_size > head_size ? (difference << 1) + difference : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= '0;
      last_log2n_q <= '0;
      last_valid_q <= 1'b0;
    end else if (read_start) begin
      head_q       <= head_q + 1'b1;
      last_log2n_q <= head_rec.log2n;
      last_valid_q <= 1'b1;
    end else if (head_skip) begin
      head_q <= head_q + 1'b1;
    end
  end

  // ==========================================================================
  // Fetch: one word per lane on even cycles into the read-ahead
  // ==========================================================================

  logic [  GROUP_W-1:0]               fetch_group_q;
  logic [   ADDR_W-1:0]               fetch_word_q;
  logic [   ADDR_W-1:0]               fetch_last_word_q;
  logic [   ADDR_W-1:0]               fetch_base_q;
  logic [N_STREAMS-1:0][SAMPLE_W-1:0] fetch_received_q;
  logic [   ADDR_W-1:0]               fetch_addr;
  logic [ SAMPLE_W-1:0]               fetch_sample;
  logic [ SAMPLE_W-1:0]               fetch_received;
  logic [          1:0]               fetch_keep;
  logic                               fetch_room;
  logic                               fetch_issue;
  logic                               fetch_block_end;
  logic                               fetch_chirp_end;
  logic                               fetch_f1_q;
  logic [          1:0]               fetch_keep_f1_q;
  logic [  GROUP_W-1:0]               fetch_group_f1_q;
  logic [  AHEAD_W-1:0]               ahead_samples_q;
  logic                               take_now;

  assign fetch_addr = fetch_base_q + fetch_word_q;
  assign fetch_sample = SAMPLE_W'({fetch_word_q, 1'b0});
  assign fetch_received = fetch_received_q[(int'(fetch_group_q)*N_LANES)/RX_LANES];
  assign fetch_keep[0] = fetch_sample < fetch_received;
  assign fetch_keep[1] = fetch_sample + SAMPLE_W'(1) < fetch_received;

  // Room for a word once this cycle's sample has left
  assign fetch_room = ahead_samples_q - AHEAD_W'(take_now) <= AHEAD_W'(AHEAD_SAMPLES - 2);
  assign fetch_issue = fetch_active_q && read_phase && fetch_room;
  assign fetch_block_end = fetch_word_q == fetch_last_word_q;
  assign fetch_chirp_end = fetch_block_end && fetch_group_q == GROUP_W'(N_GROUPS - 1);
  assign fetch_done = fetch_issue && fetch_chirp_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active_q   <= 1'b0;
      fetch_entry_q    <= '0;
      fetch_group_q    <= '0;
      fetch_word_q     <= '0;
      fetch_f1_q       <= 1'b0;
      fetch_keep_f1_q  <= '0;
      fetch_group_f1_q <= '0;
    end else begin
      fetch_f1_q <= fetch_issue;
      if (fetch_issue) begin
        fetch_keep_f1_q  <= fetch_keep;
        fetch_group_f1_q <= fetch_group_q;
      end
      if (read_start) begin
        fetch_active_q <= 1'b1;
        fetch_entry_q  <= head_entry;
        fetch_group_q  <= '0;
        fetch_word_q   <= '0;
      end else if (fetch_issue) begin
        if (fetch_chirp_end) begin
          fetch_active_q <= 1'b0;
        end
        if (fetch_block_end) begin
          fetch_word_q  <= '0;
          fetch_group_q <= fetch_group_q + GROUP_W'(1);
        end else begin
          fetch_word_q <= fetch_word_q + ADDR_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      fetch_base_q      <= entry_base_q[head_entry][ADDR_W-1:0];
      fetch_end_q       <= entry_end_q[head_entry];
      fetch_received_q  <= entry_received_q[head_entry];
      fetch_last_word_q <= ADDR_W'((head_size >> 1) - PTR_W'(1));
    end
  end

  // ==========================================================================
  // RAMs
  // ==========================================================================

  logic [N_CHANNELS-1:0][  PAIR_W-1:0]             ram_rdata;
  logic [N_CHANNELS-1:0]                           ram_read;
  logic [N_CHANNELS-1:0]                           ram_write;
  logic [ N_STREAMS-1:0][  ADDR_W-1:0]             write_addr;
  logic [ N_STREAMS-1:0][RX_LANES-1:0][PAIR_W-1:0] write_data;

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      write_addr[stream] = queue_addr_q[stream][queue_head_q[stream]];
      write_data[stream] = queue_data_q[stream][queue_head_q[stream]];
    end
    for (int channel = 0; channel < N_CHANNELS; channel++) begin
      ram_write[channel] = queue_pop[channel/RX_LANES];
      ram_read[channel]  = fetch_issue && fetch_keep[0] && int'(fetch_group_q) == channel / N_LANES;
    end
  end

  for (genvar channel = 0; channel < N_CHANNELS; channel++) begin : g_ram
    localparam int STREAM = channel / RX_LANES;
    localparam int LANE = channel % RX_LANES;

    hrs_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(PAIR_W)
    ) u_ram (
        .clk      (clk),
        .ram_en   (ram_write[channel] | ram_read[channel]),
        .ram_we   (ram_write[channel]),
        .ram_addr (write_phase ? write_addr[STREAM] : fetch_addr),
        .ram_wdata(write_data[STREAM][LANE]),
        .ram_rdata(ram_rdata[channel])
    );
  end

  // ==========================================================================
  // Read-ahead, two words per lane
  // ==========================================================================

  logic           [N_LANES-1:0][1:0][PAIR_W-1:0] ahead_word_q;
  logic                                          ahead_write_q;
  logic                                          ahead_read_q;
  logic                                          ahead_half_q;
  hrs_cbuf_word_t [N_LANES-1:0]                  ahead_sample;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_write_q   <= 1'b0;
      ahead_read_q    <= 1'b0;
      ahead_half_q    <= 1'b0;
      ahead_samples_q <= '0;
    end else begin
      if (fetch_f1_q) begin
        ahead_write_q <= !ahead_write_q;
      end
      if (take_now) begin
        ahead_half_q <= !ahead_half_q;
        if (ahead_half_q) begin
          ahead_read_q <= !ahead_read_q;
        end
      end
      ahead_samples_q <= ahead_samples_q + (fetch_f1_q ? AHEAD_W'(2) : '0) - AHEAD_W'(take_now);
    end
  end

  // Samples past the received count are zero, whether read or not
  always_ff @(posedge clk) begin
    if (fetch_f1_q) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        logic [PAIR_W-1:0] word;
        word = ram_rdata[int'(fetch_group_f1_q)*N_LANES+lane];
        if (!fetch_keep_f1_q[0]) begin
          word[WORD_W-1:0] = '0;
        end
        if (!fetch_keep_f1_q[1]) begin
          word[PAIR_W-1:WORD_W] = '0;
        end
        ahead_word_q[lane][ahead_write_q] <= word;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      ahead_sample[lane] = ahead_half_q ? ahead_word_q[lane][ahead_read_q][PAIR_W-1:WORD_W]
                                        : ahead_word_q[lane][ahead_read_q][WORD_W-1:0];
    end
  end

  // ==========================================================================
  // Output: chirps in read order, groups back to back
  // ==========================================================================

  // Chirp handed from the fetch to the output at read start
  logic           [   SLOT_W-1:0] hand_slot_q;
  logic           [  LOG2N_W-1:0] hand_log2n_q;
  logic           [LOG2_NMAX-1:0] hand_last_q;
  logic signed    [    W_EXP-1:0] hand_exp_q;
  logic           [ FIT_ID_W-1:0] hand_fit_id_q;
  logic           [    GAP_W-1:0] hand_gap_q;

  // Chirp leaving the read port
  logic                           out_active_q;
  logic           [   SLOT_W-1:0] out_slot_q;
  logic           [  LOG2N_W-1:0] out_log2n_q;
  logic           [LOG2_NMAX-1:0] out_last_q;
  logic signed    [    W_EXP-1:0] out_exp_q;
  logic           [ FIT_ID_W-1:0] out_fit_id_q;
  logic           [LOG2_NMAX-1:0] out_sample_q;
  logic           [  GROUP_W-1:0] out_group_q;
  logic           [    GAP_W-1:0] idle_q;

  logic                           out_start;
  logic           [LOG2_NMAX-1:0] take_sample;
  logic           [  GROUP_W-1:0] take_group;
  logic           [LOG2_NMAX-1:0] take_last;
  logic                           take_block_end;
  logic                           take_chirp_end;

  logic                           out_valid_q;
  hrs_cbuf_word_t [  N_LANES-1:0] out_word_q;
  hrs_block_sb_t                  out_sb_q;

  assign out_start = !out_active_q && hand_valid_q && idle_q >= hand_gap_q;
  assign take_now = be_en && ahead_samples_q != '0 && (out_active_q || out_start);
  assign take_sample = out_active_q ? out_sample_q : '0;
  assign take_group = out_active_q ? out_group_q : '0;
  assign take_last = out_active_q ? out_last_q : hand_last_q;
  assign take_block_end = take_sample == take_last;
  assign take_chirp_end = take_block_end && take_group == GROUP_W'(N_GROUPS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_valid_q <= 1'b0;
      out_active_q <= 1'b0;
      out_sample_q <= '0;
      out_group_q  <= '0;
      idle_q       <= '1;
    end else begin
      if (read_start) begin
        hand_valid_q <= 1'b1;
      end else if (take_now && !out_active_q) begin
        hand_valid_q <= 1'b0;
      end
      if (take_now) begin
        out_active_q <= !take_chirp_end;
        idle_q       <= '0;
        if (take_block_end) begin
          out_sample_q <= '0;
          out_group_q  <= take_group + GROUP_W'(1);
        end else begin
          out_sample_q <= take_sample + LOG2_NMAX'(1);
          out_group_q  <= take_group;
        end
      end else if (be_en && idle_q != '1) begin
        idle_q <= idle_q + GAP_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      hand_slot_q   <= free_slot;
      hand_log2n_q  <= head_rec.log2n;
      hand_last_q   <= LOG2_NMAX'(head_size - PTR_W'(1));
      hand_exp_q    <= head_exp;
      hand_fit_id_q <= entry_fit_status_q[head_entry].fit_id;
      hand_gap_q    <= head_gap;
    end
    if (take_now && !out_active_q) begin
      out_slot_q   <= hand_slot_q;
      out_log2n_q  <= hand_log2n_q;
      out_last_q   <= hand_last_q;
      out_exp_q    <= hand_exp_q;
      out_fit_id_q <= hand_fit_id_q;
    end
  end

  // Output register, held while be_en is low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_sb_q    <= '0;
    end else if (be_en) begin
      out_valid_q <= take_now;
      if (take_now) begin
        out_sb_q.first      <= take_sample == '0;
        out_sb_q.last       <= take_block_end;
        out_sb_q.chirp_last <= take_group == GROUP_W'(N_GROUPS - 1);
        out_sb_q.slot       <= out_active_q ? out_slot_q : hand_slot_q;
        out_sb_q.fit_id     <= out_active_q ? out_fit_id_q : hand_fit_id_q;
        out_sb_q.group      <= CHANNEL_W'(take_group);
        out_sb_q.log2n      <= out_active_q ? out_log2n_q : hand_log2n_q;
        out_sb_q.exponent   <= out_active_q ? out_exp_q : hand_exp_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_now) begin
      out_word_q <= ahead_sample;
    end
  end

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      cbuf_be_data[lane].i = out_word_q[lane].i;
      cbuf_be_data[lane].q = out_word_q[lane].q;
      cbuf_be_clip[lane]   = out_word_q[lane].clip;
    end
  end

  assign cbuf_be_valid = out_valid_q;
  assign cbuf_be_sb    = out_sb_q;

  // ==========================================================================
  // Slots
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < N_SLOTS; slot++) begin
        if (read_start && free_slot == SLOT_W'(slot)) begin
          slot_valid_q[slot] <= 1'b1;
        end else if (dma_cbuf_release && dma_cbuf_release_slot == SLOT_W'(slot)) begin
          slot_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      slot_q[free_slot].rec       <= head_rec;
      slot_q[free_slot].flags     <= entry_flags_q[head_entry];
      slot_q[free_slot].fit       <= entry_fit_status_q[head_entry];
      slot_q[free_slot].exp_chirp <= head_exp;
      slot_q[free_slot].coef      <= entry_coef_q[head_entry];
    end
  end

  assign cbuf_be_slots      = slot_q;
  assign cbuf_be_slot_valid = slot_valid_q;

  // ==========================================================================
  // Overrun decision on chirp timing's tags
  // ==========================================================================

  // Chirp timing charges an overrun to its open chirp, so the decision is
  // taken a cycle after the tag rather than at the write, COND_DELAY cycles
  // later. This side repeats the write side's chirp position on the tags and
  // the undelayed open and close. It sees the free pointer earlier than the
  // write side does, and the room only grows, so a beat it accepts always
  // fits when it is written.
  logic                               early_active_q;
  logic                               early_overrun_q;
  logic [       PTR_W-1:0]            early_words_q;
  logic [       PTR_W-1:0]            early_ptr_q;
  logic [       PTR_W-1:0]            early_room_q;
  logic [   N_STREAMS-1:0]            tag_store_q;
  logic [   N_STREAMS-1:0][PTR_W-1:0] tag_pair_q;

  logic                               early_end;
  logic [       PTR_W-1:0]            early_closing;
  logic [       PTR_W-1:0]            early_ptr_next;
  logic                               early_live;
  logic                               early_live_overrun;
  logic [       PTR_W-1:0]            early_live_room;
  logic [   N_STREAMS-1:0]            early_over;
  logic                               early_overrun;
  logic [       PTR_W-1:0]            early_beat_words;
  logic [ ALIGN_DELAY:1]              early_overrun_delay_q;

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

  // ==========================================================================
  // Status
  // ==========================================================================

  always_comb begin
    cbuf_regs_entries_used = '0;
    cbuf_regs_window_busy  = '0;
    cbuf_regs_basis_busy   = '0;
    for (int entry = 0; entry < CBUF_ENTRIES; entry++) begin
      cbuf_regs_entries_used += USED_W'(entry_used_q[entry]);
      if (entry_used_q[entry]) begin
        cbuf_regs_window_busy[entry_rec_q[entry].window_bank] = 1'b1;
        cbuf_regs_basis_busy[entry_rec_q[entry].basis_bank]   = 1'b1;
      end
    end
    for (int slot = 0; slot < N_SLOTS; slot++) begin
      if (slot_valid_q[slot]) begin
        cbuf_regs_window_busy[slot_q[slot].rec.window_bank] = 1'b1;
        cbuf_regs_basis_busy[slot_q[slot].rec.basis_bank]   = 1'b1;
      end
    end
  end

  assign cbuf_regs_be_busy = |slot_valid_q;

endmodule
