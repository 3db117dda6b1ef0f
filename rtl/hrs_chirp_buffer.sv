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
  // Signals between the sides
  // ==========================================================================

  // Write side
  logic                                                     head_queued;
  logic                                                     write_end;
  logic        [CBUF_ENTRY_W-1:0]                           write_entry_q;
  logic        [       PTR_W-1:0]                           write_ptr_next;
  logic                                                     beat_live;
  logic        [CBUF_ENTRY_W-1:0]                           beat_entry;
  logic        [   N_STREAMS-1:0]                           beat_valid;
  logic        [   N_STREAMS-1:0]                           beat_accept;
  logic                                                     overrun_now;
  logic        [   N_STREAMS-1:0]                           queue_pop;
  logic        [   N_STREAMS-1:0][  ADDR_W-1:0]             write_addr;
  logic        [   N_STREAMS-1:0][RX_LANES-1:0][PAIR_W-1:0] write_data;

  // Entries
  logic                                                     read_start;
  logic        [CBUF_ENTRY_W-1:0]                           head_entry;
  logic        [      ADDR_W-1:0]                           head_base;
  logic        [       PTR_W-1:0]                           head_end;
  logic        [   N_STREAMS-1:0][SAMPLE_W-1:0]             head_received;
  logic        [     LOG2N_W-1:0]                           head_log2n;
  logic        [       PTR_W-1:0]                           head_size;
  logic signed [       W_EXP-1:0]                           head_exp;
  logic        [    FIT_ID_W-1:0]                           head_fit_id;
  logic        [       GAP_W-1:0]                           head_gap;
  logic        [      SLOT_W-1:0]                           free_slot;

  // Read side and RAMs
  logic                                                     fetch_active_q;
  logic                                                     fetch_done;
  logic        [CBUF_ENTRY_W-1:0]                           fetch_entry_q;
  logic        [       PTR_W-1:0]                           fetch_end_q;
  logic                                                     hand_valid_q;
  logic        [      ADDR_W-1:0]                           fetch_addr;
  logic        [  N_CHANNELS-1:0]                           ram_read;
  logic        [  N_CHANNELS-1:0][  PAIR_W-1:0]             ram_rdata;

  // ==========================================================================
  // Write side
  // ==========================================================================

  hrs_chirp_buffer_write #(
      .N_STREAMS (N_STREAMS),
      .LOG2_NMAX (LOG2_NMAX),
      .COND_DELAY(COND_DELAY)
  ) u_write (
      .clk                (clk),
      .rst_n              (rst_n),
      .cond_cbuf_valid    (cond_cbuf_valid),
      .cond_cbuf_data     (cond_cbuf_data),
      .cond_cbuf_clip     (cond_cbuf_clip),
      .cond_cbuf_tag      (cond_cbuf_tag),
      .timing_cbuf_tag    (timing_cbuf_tag),
      .timing_cbuf_open   (timing_cbuf_open),
      .timing_cbuf_close  (timing_cbuf_close),
      .cbuf_timing_overrun(cbuf_timing_overrun),
      .write_phase        (write_phase),
      .open_align         (open_align),
      .open_align_entry   (open_align_entry),
      .close_align        (close_align),
      .fetch_done         (fetch_done),
      .fetch_end_q        (fetch_end_q),
      .head_entry         (head_entry),
      .head_queued        (head_queued),
      .write_end          (write_end),
      .write_entry_q      (write_entry_q),
      .write_ptr_next     (write_ptr_next),
      .beat_live          (beat_live),
      .beat_entry         (beat_entry),
      .beat_valid         (beat_valid),
      .beat_accept        (beat_accept),
      .overrun_now        (overrun_now),
      .queue_pop          (queue_pop),
      .write_addr         (write_addr),
      .write_data         (write_data)
  );

  // ==========================================================================
  // Entries, read start and slots
  // ==========================================================================

  hrs_chirp_buffer_entries #(
      .N_STREAMS    (N_STREAMS),
      .LOG2_NMAX    (LOG2_NMAX),
      .HAS_ESTIMATOR(HAS_ESTIMATOR)
  ) u_entries (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cond_cbuf_data         (cond_cbuf_data),
      .cond_cbuf_clip         (cond_cbuf_clip),
      .cond_cbuf_tag          (cond_cbuf_tag),
      .timing_cbuf_open       (timing_cbuf_open),
      .timing_cbuf_open_entry (timing_cbuf_open_entry),
      .timing_cbuf_open_rec   (timing_cbuf_open_rec),
      .timing_cbuf_open_coef  (timing_cbuf_open_coef),
      .timing_cbuf_close      (timing_cbuf_close),
      .timing_cbuf_close_entry(timing_cbuf_close_entry),
      .timing_cbuf_close_flags(timing_cbuf_close_flags),
      .cbuf_timing_free       (cbuf_timing_free),
      .cbuf_timing_free_entry (cbuf_timing_free_entry),
      .est_cbuf_fit_valid     (est_cbuf_fit_valid),
      .est_cbuf_fit_entry     (est_cbuf_fit_entry),
      .est_cbuf_fit           (est_cbuf_fit),
      .est_cbuf_coef          (est_cbuf_coef),
      .cbuf_be_slots          (cbuf_be_slots),
      .cbuf_be_slot_valid     (cbuf_be_slot_valid),
      .dma_cbuf_release       (dma_cbuf_release),
      .dma_cbuf_release_slot  (dma_cbuf_release_slot),
      .cbuf_regs_entries_used (cbuf_regs_entries_used),
      .cbuf_regs_window_busy  (cbuf_regs_window_busy),
      .cbuf_regs_basis_busy   (cbuf_regs_basis_busy),
      .cbuf_regs_be_busy      (cbuf_regs_be_busy),
      .open_align             (open_align),
      .open_align_entry       (open_align_entry),
      .close_final            (close_final),
      .close_final_entry      (close_final_entry),
      .write_end              (write_end),
      .write_entry_q          (write_entry_q),
      .write_ptr_next         (write_ptr_next),
      .beat_live              (beat_live),
      .beat_entry             (beat_entry),
      .beat_valid             (beat_valid),
      .beat_accept            (beat_accept),
      .overrun_now            (overrun_now),
      .head_queued            (head_queued),
      .fetch_active_q         (fetch_active_q),
      .fetch_done             (fetch_done),
      .fetch_entry_q          (fetch_entry_q),
      .hand_valid_q           (hand_valid_q),
      .read_start             (read_start),
      .head_entry             (head_entry),
      .head_base              (head_base),
      .head_end               (head_end),
      .head_received          (head_received),
      .head_log2n             (head_log2n),
      .head_size              (head_size),
      .head_exp               (head_exp),
      .head_fit_id            (head_fit_id),
      .head_gap               (head_gap),
      .free_slot              (free_slot)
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
      .clk           (clk),
      .rst_n         (rst_n),
      .be_en         (be_en),
      .cbuf_be_valid (cbuf_be_valid),
      .cbuf_be_data  (cbuf_be_data),
      .cbuf_be_clip  (cbuf_be_clip),
      .cbuf_be_sb    (cbuf_be_sb),
      .read_phase    (read_phase),
      .read_start    (read_start),
      .head_entry    (head_entry),
      .head_base     (head_base),
      .head_end      (head_end),
      .head_received (head_received),
      .head_log2n    (head_log2n),
      .head_size     (head_size),
      .head_exp      (head_exp),
      .head_fit_id   (head_fit_id),
      .head_gap      (head_gap),
      .free_slot     (free_slot),
      .fetch_active_q(fetch_active_q),
      .fetch_done    (fetch_done),
      .fetch_entry_q (fetch_entry_q),
      .fetch_end_q   (fetch_end_q),
      .hand_valid_q  (hand_valid_q),
      .fetch_addr    (fetch_addr),
      .ram_read      (ram_read),
      .ram_rdata     (ram_rdata)
  );


  // ==========================================================================
  // RAMs
  // ==========================================================================

  logic [N_CHANNELS-1:0] ram_write;

  always_comb begin
    for (int channel = 0; channel < N_CHANNELS; channel++) begin
      ram_write[channel] = queue_pop[channel/RX_LANES];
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

endmodule
