// ----------------------------------------------------------------------------
// hrs_chirp_buffer.sv : chirp buffer pool RAMs and beat alignment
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
  localparam int PAIR_W = 2 * $bits(hrs_cbuf_word_t);
  localparam int RX_LANES = REF_LANE;
  localparam int N_GROUPS = N_CHANNELS / N_LANES;
  localparam int GROUP_W = N_GROUPS > 1 ? $clog2(N_GROUPS) : 1;
  localparam int ALIGN_DELAY = COND_DELAY - 1;
  localparam int PEAK_STAGES = 4;
  localparam int CLOSE_DELAY = COND_DELAY + PEAK_STAGES;
  localparam int GAP_W = LOG2_NMAX + 2;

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
  // Cycle parity
  // ==========================================================================

  // Even cycles read the RAMs, odd cycles write them
  logic phase_q;
  logic cbuf_read_phase;
  logic cbuf_write_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign cbuf_read_phase  = !phase_q;
  assign cbuf_write_phase = phase_q;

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
  logic                                      cbuf_open_align;
  logic [CBUF_ENTRY_W-1:0]                   cbuf_open_align_entry;
  logic                                      cbuf_write_close_align;
  logic                                      cbuf_entries_close_final;
  logic [CBUF_ENTRY_W-1:0]                   cbuf_entries_close_final_entry;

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

  assign cbuf_open_align                = open_delay_q[ALIGN_DELAY];
  assign cbuf_open_align_entry          = open_entry_delay_q[ALIGN_DELAY];
  assign cbuf_write_close_align         = close_delay_q[ALIGN_DELAY];
  assign cbuf_entries_close_final       = close_delay_q[CLOSE_DELAY];
  assign cbuf_entries_close_final_entry = close_entry_delay_q[CLOSE_DELAY];

  // ==========================================================================
  // Signals between the sides
  // ==========================================================================

  // Write side
  logic                                                     write_entries_head_queued;
  logic                                                     write_entries_end;
  logic        [CBUF_ENTRY_W-1:0]                           write_entries_entry_q;
  logic        [       PTR_W-1:0]                           write_entries_ptr_next;
  logic                                                     write_entries_beat_live;
  logic        [CBUF_ENTRY_W-1:0]                           write_entries_beat_entry;
  logic        [   N_STREAMS-1:0]                           write_entries_beat_valid;
  logic        [   N_STREAMS-1:0]                           write_entries_beat_accept;
  logic                                                     write_entries_overrun_now;
  logic        [   N_STREAMS-1:0]                           write_ram_queue_pop;
  logic        [   N_STREAMS-1:0][  ADDR_W-1:0]             write_ram_addr;
  logic        [   N_STREAMS-1:0][RX_LANES-1:0][PAIR_W-1:0] write_ram_data;

  // Entries
  logic                                                     entries_read_start;
  logic        [CBUF_ENTRY_W-1:0]                           entries_head_entry;
  logic        [      ADDR_W-1:0]                           entries_read_head_base;
  logic        [       PTR_W-1:0]                           entries_read_head_end;
  logic        [   N_STREAMS-1:0][SAMPLE_W-1:0]             entries_read_head_received;
  logic        [     LOG2N_W-1:0]                           entries_read_head_log2n;
  logic        [       PTR_W-1:0]                           entries_read_head_size;
  logic signed [       W_EXP-1:0]                           entries_read_head_exp;
  logic        [    FIT_ID_W-1:0]                           entries_read_head_fit_id;
  logic        [       GAP_W-1:0]                           entries_read_head_gap;
  logic        [      SLOT_W-1:0]                           entries_read_free_slot;

  // Read side and RAMs
  logic                                                     read_entries_fetch_active_q;
  logic                                                     read_fetch_done;
  logic        [CBUF_ENTRY_W-1:0]                           read_entries_fetch_entry_q;
  logic        [       PTR_W-1:0]                           read_write_fetch_end_q;
  logic                                                     read_entries_hand_valid_q;
  logic        [      ADDR_W-1:0]                           read_ram_addr;
  logic        [  N_CHANNELS-1:0]                           read_ram_en;
  logic        [  N_CHANNELS-1:0][  PAIR_W-1:0]             ram_read_data;

  // ==========================================================================
  // Write side
  // ==========================================================================

  hrs_chirp_buffer_write #(
      .N_STREAMS (N_STREAMS),
      .LOG2_NMAX (LOG2_NMAX),
      .COND_DELAY(COND_DELAY)
  ) u_write (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cond_cbuf_valid          (cond_cbuf_valid),
      .cond_cbuf_data           (cond_cbuf_data),
      .cond_cbuf_clip           (cond_cbuf_clip),
      .cond_cbuf_tag            (cond_cbuf_tag),
      .timing_cbuf_tag          (timing_cbuf_tag),
      .timing_cbuf_open         (timing_cbuf_open),
      .timing_cbuf_close        (timing_cbuf_close),
      .cbuf_timing_overrun      (cbuf_timing_overrun),
      .cbuf_write_phase         (cbuf_write_phase),
      .cbuf_open_align          (cbuf_open_align),
      .cbuf_open_align_entry    (cbuf_open_align_entry),
      .cbuf_write_close_align   (cbuf_write_close_align),
      .read_fetch_done          (read_fetch_done),
      .read_write_fetch_end_q   (read_write_fetch_end_q),
      .entries_head_entry       (entries_head_entry),
      .write_entries_head_queued(write_entries_head_queued),
      .write_entries_end        (write_entries_end),
      .write_entries_entry_q    (write_entries_entry_q),
      .write_entries_ptr_next   (write_entries_ptr_next),
      .write_entries_beat_live  (write_entries_beat_live),
      .write_entries_beat_entry (write_entries_beat_entry),
      .write_entries_beat_valid (write_entries_beat_valid),
      .write_entries_beat_accept(write_entries_beat_accept),
      .write_entries_overrun_now(write_entries_overrun_now),
      .write_ram_queue_pop      (write_ram_queue_pop),
      .write_ram_addr           (write_ram_addr),
      .write_ram_data           (write_ram_data)
  );

  // ==========================================================================
  // Entries, read start and slots
  // ==========================================================================

  hrs_chirp_buffer_entries #(
      .N_STREAMS    (N_STREAMS),
      .LOG2_NMAX    (LOG2_NMAX),
      .HAS_ESTIMATOR(HAS_ESTIMATOR)
  ) u_entries (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .cond_cbuf_data                (cond_cbuf_data),
      .cond_cbuf_clip                (cond_cbuf_clip),
      .cond_cbuf_tag                 (cond_cbuf_tag),
      .timing_cbuf_open              (timing_cbuf_open),
      .timing_cbuf_open_entry        (timing_cbuf_open_entry),
      .timing_cbuf_open_rec          (timing_cbuf_open_rec),
      .timing_cbuf_open_coef         (timing_cbuf_open_coef),
      .timing_cbuf_close             (timing_cbuf_close),
      .timing_cbuf_close_entry       (timing_cbuf_close_entry),
      .timing_cbuf_close_flags       (timing_cbuf_close_flags),
      .cbuf_timing_free              (cbuf_timing_free),
      .cbuf_timing_free_entry        (cbuf_timing_free_entry),
      .est_cbuf_fit_valid            (est_cbuf_fit_valid),
      .est_cbuf_fit_entry            (est_cbuf_fit_entry),
      .est_cbuf_fit                  (est_cbuf_fit),
      .est_cbuf_coef                 (est_cbuf_coef),
      .cbuf_be_slots                 (cbuf_be_slots),
      .cbuf_be_slot_valid            (cbuf_be_slot_valid),
      .dma_cbuf_release              (dma_cbuf_release),
      .dma_cbuf_release_slot         (dma_cbuf_release_slot),
      .cbuf_regs_entries_used        (cbuf_regs_entries_used),
      .cbuf_regs_window_busy         (cbuf_regs_window_busy),
      .cbuf_regs_basis_busy          (cbuf_regs_basis_busy),
      .cbuf_regs_be_busy             (cbuf_regs_be_busy),
      .cbuf_open_align               (cbuf_open_align),
      .cbuf_open_align_entry         (cbuf_open_align_entry),
      .cbuf_entries_close_final      (cbuf_entries_close_final),
      .cbuf_entries_close_final_entry(cbuf_entries_close_final_entry),
      .write_entries_end             (write_entries_end),
      .write_entries_entry_q         (write_entries_entry_q),
      .write_entries_ptr_next        (write_entries_ptr_next),
      .write_entries_beat_live       (write_entries_beat_live),
      .write_entries_beat_entry      (write_entries_beat_entry),
      .write_entries_beat_valid      (write_entries_beat_valid),
      .write_entries_beat_accept     (write_entries_beat_accept),
      .write_entries_overrun_now     (write_entries_overrun_now),
      .write_entries_head_queued     (write_entries_head_queued),
      .read_entries_fetch_active_q   (read_entries_fetch_active_q),
      .read_fetch_done               (read_fetch_done),
      .read_entries_fetch_entry_q    (read_entries_fetch_entry_q),
      .read_entries_hand_valid_q     (read_entries_hand_valid_q),
      .entries_read_start            (entries_read_start),
      .entries_head_entry            (entries_head_entry),
      .entries_read_head_base        (entries_read_head_base),
      .entries_read_head_end         (entries_read_head_end),
      .entries_read_head_received    (entries_read_head_received),
      .entries_read_head_log2n       (entries_read_head_log2n),
      .entries_read_head_size        (entries_read_head_size),
      .entries_read_head_exp         (entries_read_head_exp),
      .entries_read_head_fit_id      (entries_read_head_fit_id),
      .entries_read_head_gap         (entries_read_head_gap),
      .entries_read_free_slot        (entries_read_free_slot)
  );

  // ==========================================================================
  // Read side
  // ==========================================================================

  hrs_chirp_buffer_read #(
      .N_CHANNELS(N_CHANNELS),
      .N_STREAMS (N_STREAMS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX)
  ) u_read (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .be_en                      (be_en),
      .cbuf_be_valid              (cbuf_be_valid),
      .cbuf_be_data               (cbuf_be_data),
      .cbuf_be_clip               (cbuf_be_clip),
      .cbuf_be_sb                 (cbuf_be_sb),
      .cbuf_read_phase            (cbuf_read_phase),
      .entries_read_start         (entries_read_start),
      .entries_head_entry         (entries_head_entry),
      .entries_read_head_base     (entries_read_head_base),
      .entries_read_head_end      (entries_read_head_end),
      .entries_read_head_received (entries_read_head_received),
      .entries_read_head_log2n    (entries_read_head_log2n),
      .entries_read_head_size     (entries_read_head_size),
      .entries_read_head_exp      (entries_read_head_exp),
      .entries_read_head_fit_id   (entries_read_head_fit_id),
      .entries_read_head_gap      (entries_read_head_gap),
      .entries_read_free_slot     (entries_read_free_slot),
      .read_entries_fetch_active_q(read_entries_fetch_active_q),
      .read_fetch_done            (read_fetch_done),
      .read_entries_fetch_entry_q (read_entries_fetch_entry_q),
      .read_write_fetch_end_q     (read_write_fetch_end_q),
      .read_entries_hand_valid_q  (read_entries_hand_valid_q),
      .read_ram_addr              (read_ram_addr),
      .read_ram_en                (read_ram_en),
      .ram_read_data              (ram_read_data)
  );


  // ==========================================================================
  // RAMs
  // ==========================================================================

  logic [N_CHANNELS-1:0] ram_write;

  always_comb begin
    for (int channel = 0; channel < N_CHANNELS; channel++) begin
      ram_write[channel] = write_ram_queue_pop[channel/RX_LANES];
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
        .ram_en   (ram_write[channel] | read_ram_en[channel]),
        .ram_we   (ram_write[channel]),
        .ram_addr (cbuf_write_phase ? write_ram_addr[STREAM] : read_ram_addr),
        .ram_wdata(write_ram_data[STREAM][LANE]),
        .ram_rdata(ram_read_data[channel])
    );
  end

endmodule
