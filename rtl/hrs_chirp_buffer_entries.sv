// ----------------------------------------------------------------------------
// hrs_chirp_buffer_entries.sv : chirp entries, chirp peak, read start and slots
// ----------------------------------------------------------------------------

module hrs_chirp_buffer_entries
  import hrs_pkg::*;
#(
    parameter int N_STREAMS = 4,
    parameter int LOG2_NMAX = 11,
    parameter bit HAS_ESTIMATOR = 1'b1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  hrs_cond_sample_t [   N_STREAMS-1:0][REF_LANE-1:0] cond_cbuf_data,
    input  logic             [   N_STREAMS-1:0][REF_LANE-1:0] cond_cbuf_clip,
    input  hrs_beat_tag_t    [   N_STREAMS-1:0]               cond_cbuf_tag,
    input  logic                                              timing_cbuf_open,
    input  logic             [CBUF_ENTRY_W-1:0]               timing_cbuf_open_entry,
    input  hrs_chirp_rec_t                                    timing_cbuf_open_rec,
    input  hrs_coef_t                                         timing_cbuf_open_coef,
    input  logic                                              timing_cbuf_close,
    input  logic             [CBUF_ENTRY_W-1:0]               timing_cbuf_close_entry,
    input  hrs_chirp_flags_t                                  timing_cbuf_close_flags,
    output logic                                              cbuf_timing_free,
    output logic             [CBUF_ENTRY_W-1:0]               cbuf_timing_free_entry,
    input  logic                                              est_cbuf_fit_valid,
    input  logic             [CBUF_ENTRY_W-1:0]               est_cbuf_fit_entry,
    input  hrs_fit_status_t                                   est_cbuf_fit,
    input  hrs_coef_t                                         est_cbuf_coef,
    output hrs_slot_t        [     N_SLOTS-1:0]               cbuf_be_slots,
    output logic             [     N_SLOTS-1:0]               cbuf_be_slot_valid,
    input  logic                                              dma_cbuf_release,
    input  logic             [      SLOT_W-1:0]               dma_cbuf_release_slot,
    output logic             [             2:0]               cbuf_regs_entries_used,
    output logic             [             1:0]               cbuf_regs_window_busy,
    output logic             [             1:0]               cbuf_regs_basis_busy,
    output logic                                              cbuf_regs_be_busy,
    input  logic                                              cbuf_open_align,
    input  logic             [CBUF_ENTRY_W-1:0]               cbuf_open_align_entry,
    input  logic                                              cbuf_entries_close_final,
    input  logic             [CBUF_ENTRY_W-1:0]               cbuf_entries_close_final_entry,
    input  logic                                              write_entries_end,
    input  logic             [CBUF_ENTRY_W-1:0]               write_entries_entry_q,
    input  logic             [     LOG2_NMAX:0]               write_entries_ptr_next,
    input  logic                                              write_entries_beat_live,
    input  logic             [CBUF_ENTRY_W-1:0]               write_entries_beat_entry,
    input  logic             [   N_STREAMS-1:0]               write_entries_beat_valid,
    input  logic             [   N_STREAMS-1:0]               write_entries_beat_accept,
    input  logic                                              write_entries_overrun_now,
    input  logic                                              write_entries_head_queued,
    input  logic                                              read_entries_fetch_active_q,
    input  logic                                              read_fetch_done,
    input  logic             [CBUF_ENTRY_W-1:0]               read_entries_fetch_entry_q,
    input  logic                                              read_entries_hand_valid_q,
    output logic                                              entries_read_start,
    output logic             [CBUF_ENTRY_W-1:0]               entries_head_entry,
    output logic             [   LOG2_NMAX-1:0]               entries_read_head_base,
    output logic             [     LOG2_NMAX:0]               entries_read_head_end,
    output logic             [   N_STREAMS-1:0][SAMPLE_W-1:0] entries_read_head_received,
    output logic             [     LOG2N_W-1:0]               entries_read_head_log2n,
    output logic             [     LOG2_NMAX:0]               entries_read_head_size,
    output logic signed      [       W_EXP-1:0]               entries_read_head_exp,
    output logic             [    FIT_ID_W-1:0]               entries_read_head_fit_id,
    output logic             [   LOG2_NMAX+1:0]               entries_read_head_gap,
    output logic             [      SLOT_W-1:0]               entries_read_free_slot
);

  localparam int ADDR_W = LOG2_NMAX;
  localparam int PTR_W = LOG2_NMAX + 1;
  localparam int RX_LANES = REF_LANE;
  localparam int PEAK_W = W_COND - 1;
  localparam int BITLEN_W = $clog2(PEAK_W + 1);
  localparam int GAP_W = LOG2_NMAX + 2;
  localparam int USED_W = 3;
  localparam int STREAM_SLOTS = 1 << $clog2(N_STREAMS);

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
  logic                                                             head_skip;

  assign pending = alloc_q - head_q;
  assign pending_after_open = pending + (CBUF_ENTRY_W + 1)'(timing_cbuf_open);
  assign entries_head_entry = head_q[CBUF_ENTRY_W-1:0];

  // The entry named by an open in this cycle is no longer offered, because
  // chirp timing may open the next chirp in the same cycle. An entry freed
  // early by an overrun is offered only once the reader has passed it.
  assign offer_entry = alloc_q[CBUF_ENTRY_W-1:0] + CBUF_ENTRY_W'(timing_cbuf_open);
  assign cbuf_timing_free_entry = offer_entry;
  assign cbuf_timing_free = !entry_used_q[offer_entry]
                          && pending_after_open < (CBUF_ENTRY_W + 1)'(CBUF_ENTRIES);

  assign head_skip = pending != '0 && entry_overrun_q[entries_head_entry];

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
      peak_valid_p1 <= write_entries_beat_accept;
    end
  end

  always_ff @(posedge clk) begin
    peak_entry_p1 <= write_entries_beat_entry;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (write_entries_beat_valid[stream]) begin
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
    assign closing = cbuf_entries_close_final && cbuf_entries_close_final_entry == CBUF_ENTRY_W'(entry);
    assign fitting = HAS_ESTIMATOR && est_cbuf_fit_valid
                   && est_cbuf_fit_entry == CBUF_ENTRY_W'(entry);
    assign overrunning = write_entries_overrun_now && write_entries_beat_entry == CBUF_ENTRY_W'(entry);
    assign writing = write_entries_beat_live && write_entries_beat_entry == CBUF_ENTRY_W'(entry);

    // An overrun chirp holds no room, so its entry goes with its decision.
    // It waits for its own close as well, because a close still in the delay
    // line would otherwise mark the entry's next chirp closed.
    assign entry_release[entry] = (read_fetch_done && read_entries_fetch_entry_q == CBUF_ENTRY_W'(entry))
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
          if (writing && write_entries_beat_accept[stream]) begin
            entry_received_q[entry][stream] <= SAMPLE_W'(cond_cbuf_tag[stream].index) + 1'b1;
          end
        end
      end
      if (timing_cbuf_close && timing_cbuf_close_entry == CBUF_ENTRY_W'(entry)) begin
        entry_flags_q[entry] <= timing_cbuf_close_flags;
      end
      if (cbuf_open_align && cbuf_open_align_entry == CBUF_ENTRY_W'(entry)) begin
        entry_base_q[entry] <= write_entries_ptr_next;
      end
      if (write_entries_end && write_entries_entry_q == CBUF_ENTRY_W'(entry)) begin
        entry_end_q[entry] <= write_entries_ptr_next;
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

  logic                          head_ready;
  logic                          slot_available;
  hrs_slot_t      [ N_SLOTS-1:0] slot_q;
  logic           [ N_SLOTS-1:0] slot_valid_q;
  hrs_chirp_rec_t                head_rec;
  logic           [BITLEN_W-1:0] head_bitlen;
  logic           [ LOG2N_W-1:0] last_log2n_q;
  logic                          last_valid_q;
  logic           [   PTR_W-1:0] last_size;

  assign head_rec = entry_rec_q[entries_head_entry];
  assign head_ready = pending != '0 && !entry_overrun_q[entries_head_entry] && entry_closed_q[entries_head_entry]
                    && entry_fit_q[entries_head_entry];
  assign entries_read_start = head_ready && slot_available && !read_entries_fetch_active_q && !read_entries_hand_valid_q
                    && !write_entries_head_queued;

  always_comb begin
    slot_available = 1'b0;
    entries_read_free_slot = '0;
    for (int slot = N_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        slot_available = 1'b1;
        entries_read_free_slot = SLOT_W'(slot);
      end
    end
  end

  // Chirp exponent from the entry peak
  always_comb begin
    head_bitlen = '0;
    for (int position = 0; position < PEAK_W; position++) begin
      if (entry_peak_q[entries_head_entry][position]) begin
        head_bitlen = BITLEN_W'(position + 1);
      end
    end
    entries_read_head_exp = W_EXP'(signed'({1'b0, head_bitlen})) - W_EXP'(W_MANT);
  end

  // Gap behind a larger chirp, 3 (N1 - N2) advances
  assign entries_read_head_size = PTR_W'(1) << head_rec.log2n;
  assign last_size = PTR_W'(1) << last_log2n_q;

  always_comb begin
    logic [GAP_W-1:0] difference;
    difference = GAP_W'(last_size - entries_read_head_size);
    entries_read_head_gap   = last_valid_q && last_size > entries_read_head_size ? (difference << 1) + difference : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= '0;
      last_log2n_q <= '0;
      last_valid_q <= 1'b0;
    end else if (entries_read_start) begin
      head_q       <= head_q + 1'b1;
      last_log2n_q <= head_rec.log2n;
      last_valid_q <= 1'b1;
    end else if (head_skip) begin
      head_q <= head_q + 1'b1;
    end
  end

  // ==========================================================================
  // Chirp handed to the read side
  // ==========================================================================

  assign entries_read_head_base     = entry_base_q[entries_head_entry][ADDR_W-1:0];
  assign entries_read_head_end      = entry_end_q[entries_head_entry];
  assign entries_read_head_received = entry_received_q[entries_head_entry];
  assign entries_read_head_log2n    = head_rec.log2n;
  assign entries_read_head_fit_id   = entry_fit_status_q[entries_head_entry].fit_id;

  // ==========================================================================
  // Slots
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < N_SLOTS; slot++) begin
        if (entries_read_start && entries_read_free_slot == SLOT_W'(slot)) begin
          slot_valid_q[slot] <= 1'b1;
        end else if (dma_cbuf_release && dma_cbuf_release_slot == SLOT_W'(slot)) begin
          slot_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entries_read_start) begin
      slot_q[entries_read_free_slot].rec       <= head_rec;
      slot_q[entries_read_free_slot].flags     <= entry_flags_q[entries_head_entry];
      slot_q[entries_read_free_slot].fit       <= entry_fit_status_q[entries_head_entry];
      slot_q[entries_read_free_slot].exp_chirp <= entries_read_head_exp;
      slot_q[entries_read_free_slot].coef      <= entry_coef_q[entries_head_entry];
    end
  end

  assign cbuf_be_slots      = slot_q;
  assign cbuf_be_slot_valid = slot_valid_q;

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
