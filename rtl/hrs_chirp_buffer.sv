// ----------------------------------------------------------------------------
// hrs_chirp_buffer.sv : two-bank chirp store and back-end slots
// ----------------------------------------------------------------------------

module hrs_chirp_buffer
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_STREAMS = 4,
    parameter int N_LANES = 2,
    parameter int LOG2_NMAX = 11,
    parameter bit HAS_ESTIMATOR = 1'b0
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic             [N_STREAMS-1:0]               cond_cbuf_valid,
    input  hrs_cond_sample_t [N_STREAMS-1:0][REF_LANE-1:0] cond_cbuf_data,
    input  logic             [N_STREAMS-1:0][REF_LANE-1:0] cond_cbuf_clip,
    input  hrs_beat_tag_t    [N_STREAMS-1:0]               cond_cbuf_tag,
    input  logic                                           timing_cbuf_open,
    input  logic                                           timing_cbuf_open_bank,
    input  hrs_chirp_rec_t                                 timing_cbuf_open_rec,
    input  hrs_coef_t                                      timing_cbuf_open_coef,
    input  logic                                           timing_cbuf_close,
    input  logic                                           timing_cbuf_close_bank,
    input  hrs_chirp_flags_t                               timing_cbuf_close_flags,
    output logic                                           cbuf_timing_free,
    output logic                                           cbuf_timing_free_bank,
    input  logic                                           est_cbuf_fit_valid,
    input  logic                                           est_cbuf_fit_bank,
    input  hrs_fit_status_t                                est_cbuf_fit,
    input  hrs_coef_t                                      est_cbuf_coef,
    input  logic                                           be_en,
    input  logic                                           be_cbuf_drained,
    output logic                                           cbuf_be_valid,
    output hrs_cond_sample_t [  N_LANES-1:0]               cbuf_be_data,
    output logic             [  N_LANES-1:0]               cbuf_be_clip,
    output hrs_block_sb_t                                  cbuf_be_sb,
    output hrs_slot_t        [  N_SLOTS-1:0]               cbuf_be_slots,
    output logic             [  N_SLOTS-1:0]               cbuf_be_slot_valid,
    input  logic                                           dma_cbuf_release,
    input  logic             [   SLOT_W-1:0]               dma_cbuf_release_slot,
    output logic             [          1:0]               cbuf_regs_banks_busy,
    output logic             [          1:0]               cbuf_regs_window_busy,
    output logic             [          1:0]               cbuf_regs_basis_busy,
    output logic                                           cbuf_regs_be_busy
);

  localparam int N_BANKS = 2;
  localparam int DEPTH = 2 ** LOG2_NMAX;
  localparam int WORD_W = $bits(hrs_cbuf_word_t);
  localparam int N_GROUPS = N_CHANNELS / N_LANES;
  localparam int GROUP_W = N_GROUPS > 1 ? $clog2(N_GROUPS) : 1;
  localparam int RX_LANES = REF_LANE;
  localparam int PEAK_W = W_COND - 1;
  localparam int PEAK_STAGES = 2;
  localparam int CLOSE_DELAY = COND_LATENCY + PEAK_STAGES;
  localparam int BITLEN_W = $clog2(PEAK_W + 1);

  typedef enum logic [1:0] {
    BANK_FREE    = 2'd0,
    BANK_OPEN    = 2'd1,
    BANK_CLOSED  = 2'd2,
    BANK_READING = 2'd3
  } bank_state_e;

  if (N_CHANNELS != RX_LANES * N_STREAMS || N_CHANNELS % N_LANES != 0
      || RX_LANES % N_LANES != 0) begin : g_bad_build
    $error(
        "hrs_chirp_buffer: %0d channels, %0d streams, %0d lanes do not fit",
        N_CHANNELS,
        N_STREAMS,
        N_LANES
    );
  end

  // ==========================================================================
  // Bank state
  // ==========================================================================

  bank_state_e      [N_BANKS-1:0]                              bank_state_q;
  hrs_chirp_rec_t   [N_BANKS-1:0]                              bank_rec_q;
  hrs_chirp_flags_t [N_BANKS-1:0]                              bank_flags_q;
  hrs_coef_t        [N_BANKS-1:0]                              bank_coef_q;
  hrs_fit_status_t  [N_BANKS-1:0]                              bank_fit_q;
  logic             [N_BANKS-1:0]                              bank_fit_done_q;
  logic             [N_BANKS-1:0][   PEAK_W-1:0]               bank_peak_q;
  logic             [N_BANKS-1:0][N_STREAMS-1:0][SAMPLE_W-1:0] bank_received_q;

  logic             [N_BANKS-1:0]                              bank_free;
  logic                                                        read_head;
  logic                                                        read_start;
  logic             [N_BANKS-1:0]                              bank_ready;
  logic             [N_BANKS-1:0]                              bank_release;

  // The bank named by an open in this cycle is no longer offered, because
  // chirp timing may open a second chirp in the same cycle.
  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      bank_free[bank] = bank_state_q[bank] == BANK_FREE
                      && !(timing_cbuf_open && timing_cbuf_open_bank == bank[0]);
    end
  end

  assign cbuf_timing_free      = |bank_free;
  assign cbuf_timing_free_bank = !bank_free[0];

  // ==========================================================================
  // Close, delayed behind the last beats and the peak
  // ==========================================================================

  logic             [CLOSE_DELAY:1] close_valid_q;
  logic             [CLOSE_DELAY:1] close_bank_q;
  hrs_chirp_flags_t [CLOSE_DELAY:1] close_flags_q;
  logic                             close_arrive;
  logic                             close_arrive_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= '0;
    end else begin
      close_valid_q <= {close_valid_q[CLOSE_DELAY-1:1], timing_cbuf_close};
    end
  end

  always_ff @(posedge clk) begin
    if (timing_cbuf_close) begin
      close_bank_q[1]  <= timing_cbuf_close_bank;
      close_flags_q[1] <= timing_cbuf_close_flags;
    end
    for (int stage = 2; stage <= CLOSE_DELAY; stage++) begin
      if (close_valid_q[stage-1]) begin
        close_bank_q[stage]  <= close_bank_q[stage-1];
        close_flags_q[stage] <= close_flags_q[stage-1];
      end
    end
  end

  assign close_arrive      = close_valid_q[CLOSE_DELAY];
  assign close_arrive_bank = close_bank_q[CLOSE_DELAY];

  // ==========================================================================
  // Write side
  // ==========================================================================

  logic           [   N_BANKS-1:0][N_CHANNELS-1:0] write_en;
  logic           [N_CHANNELS-1:0][ LOG2_NMAX-1:0] write_addr;
  hrs_cbuf_word_t [N_CHANNELS-1:0]                 write_word;
  logic           [ N_STREAMS-1:0]                 write_stream;

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      write_stream[stream] = cond_cbuf_valid[stream] & cond_cbuf_tag[stream].store;
      for (int lane = 0; lane < RX_LANES; lane++) begin
        write_addr[stream*RX_LANES+lane] = cond_cbuf_tag[stream].index[LOG2_NMAX-1:0];
        write_word[stream*RX_LANES+lane].clip = cond_cbuf_clip[stream][lane];
        write_word[stream*RX_LANES+lane].q = cond_cbuf_data[stream][lane].q;
        write_word[stream*RX_LANES+lane].i = cond_cbuf_data[stream][lane].i;
        for (int bank = 0; bank < N_BANKS; bank++) begin
          write_en[bank][stream*RX_LANES+lane] = write_stream[stream]
                                               && cond_cbuf_tag[stream].bank == bank[0];
        end
      end
    end
  end

  // ==========================================================================
  // Chirp peak
  // ==========================================================================

  logic [N_STREAMS-1:0][PEAK_W-1:0] peak_s1;
  logic [N_STREAMS-1:0]             peak_valid_s1;
  logic [N_STREAMS-1:0]             peak_bank_s1;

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

  // Stage p1: largest unclipped component per stream. Clipped components
  // count as zero, and the eight candidates meet in a tree of three levels
  // rather than a chain of eight compares, which misses the clock.
  localparam int CANDIDATES = 1 << $clog2(2 * RX_LANES);
  localparam int STREAM_SLOTS = 1 << $clog2(N_STREAMS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_valid_s1 <= '0;
    end else begin
      peak_valid_s1 <= write_stream;
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (write_stream[stream]) begin
        logic [CANDIDATES-1:0][PEAK_W-1:0] level;
        level = '0;
        for (int lane = 0; lane < RX_LANES; lane++) begin
          level[2*lane] = cond_cbuf_clip[stream][lane] ? '0 :
              magnitude(cond_cbuf_data[stream][lane].i);
          level[2*lane+1] = cond_cbuf_clip[stream][lane] ? '0 :
              magnitude(cond_cbuf_data[stream][lane].q);
        end
        for (int width = CANDIDATES / 2; width >= 1; width /= 2) begin
          for (int index = 0; index < width; index++) begin
            level[index] = larger(level[2*index], level[2*index+1]);
          end
        end
        peak_s1[stream]      <= level[0];
        peak_bank_s1[stream] <= cond_cbuf_tag[stream].bank;
      end
    end
  end

  // Stage p2: bank peak, streams of other banks counting as zero
  logic [N_BANKS-1:0][PEAK_W-1:0] peak_in;

  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      logic [STREAM_SLOTS-1:0][PEAK_W-1:0] level;
      level = '0;
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        level[stream] = peak_valid_s1[stream] && peak_bank_s1[stream] == bank[0]
                      ? peak_s1[stream] : '0;
      end
      for (int width = STREAM_SLOTS / 2; width >= 1; width /= 2) begin
        for (int index = 0; index < width; index++) begin
          level[index] = larger(level[2*index], level[2*index+1]);
        end
      end
      peak_in[bank] = larger(bank_peak_q[bank], level[0]);
    end
  end

  // ==========================================================================
  // Bank records
  // ==========================================================================

  hrs_fit_status_t seed_fit;

  always_comb begin
    seed_fit = '0;
    seed_fit.decision = FIT_SEED;
  end

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_bank
    logic opening;
    logic closing;
    logic fitting;

    assign opening = timing_cbuf_open && timing_cbuf_open_bank == bank[0];
    assign closing = close_arrive && close_arrive_bank == bank[0];
    assign fitting = HAS_ESTIMATOR && est_cbuf_fit_valid && est_cbuf_fit_bank == bank[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_state_q[bank] <= BANK_FREE;
      end else if (opening) begin
        bank_state_q[bank] <= BANK_OPEN;
      end else if (closing) begin
        bank_state_q[bank] <= BANK_CLOSED;
      end else if (bank_release[bank]) begin
        bank_state_q[bank] <= BANK_FREE;
      end else if (read_start && read_head == bank[0]) begin
        bank_state_q[bank] <= BANK_READING;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_fit_done_q[bank] <= 1'b0;
        bank_peak_q[bank]     <= '0;
        bank_received_q[bank] <= '0;
      end else if (opening) begin
        bank_fit_done_q[bank] <= !HAS_ESTIMATOR;
        bank_peak_q[bank]     <= '0;
        bank_received_q[bank] <= '0;
      end else begin
        bank_peak_q[bank] <= peak_in[bank];
        if (fitting) begin
          bank_fit_done_q[bank] <= 1'b1;
        end
        for (int stream = 0; stream < N_STREAMS; stream++) begin
          if (write_stream[stream] && cond_cbuf_tag[stream].bank == bank[0]) begin
            bank_received_q[bank][stream] <= SAMPLE_W'(cond_cbuf_tag[stream].index) + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (opening) begin
        bank_rec_q[bank]  <= timing_cbuf_open_rec;
        bank_coef_q[bank] <= timing_cbuf_open_coef;
        bank_fit_q[bank]  <= seed_fit;
      end else if (fitting) begin
        bank_coef_q[bank] <= est_cbuf_coef;
        bank_fit_q[bank]  <= est_cbuf_fit;
      end
      if (closing) begin
        bank_flags_q[bank] <= close_flags_q[CLOSE_DELAY];
      end
    end

    assign bank_ready[bank] = bank_state_q[bank] == BANK_CLOSED && bank_fit_done_q[bank];
  end

  // ==========================================================================
  // Close order
  // ==========================================================================

  logic [N_BANKS-1:0] order_q;
  logic [        1:0] order_count_q;

  assign read_head = order_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      case ({
        close_arrive, read_start
      })
        2'b10: begin
          order_q[order_count_q[0]] <= close_arrive_bank;
          order_count_q <= order_count_q + 2'd1;
        end
        2'b01: begin
          order_q[0] <= order_q[1];
          order_count_q <= order_count_q - 2'd1;
        end
        2'b11: begin
          if (order_count_q == 2'd1) begin
            order_q[0] <= close_arrive_bank;
          end else begin
            order_q[0] <= order_q[1];
            order_q[1] <= close_arrive_bank;
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Read control
  // ==========================================================================

  logic                                         reading_q;
  logic                                         read_bank_q;
  logic           [   SLOT_W-1:0]               read_slot_q;
  logic           [  LOG2N_W-1:0]               read_log2n_q;
  logic           [  LOG2N_W-1:0]               last_log2n_q;
  logic                                         last_log2n_valid_q;
  logic signed    [    W_EXP-1:0]               read_exp_q;
  logic           [  GROUP_W-1:0]               read_group_q;
  logic           [LOG2_NMAX-1:0]               read_sample_q;
  logic           [LOG2_NMAX-1:0]               read_last_sample;
  logic                                         read_issue;
  logic                                         read_block_end;
  logic                                         read_chirp_end;
  logic           [   SLOT_W-1:0]               free_slot;
  logic                                         slot_available;
  hrs_chirp_rec_t                               head_rec;
  logic signed    [    W_EXP-1:0]               head_exp;
  logic           [ BITLEN_W-1:0]               head_bitlen;
  logic           [N_STREAMS-1:0][SAMPLE_W-1:0] read_received;
  logic           [  N_LANES-1:0]               read_zero;
  logic           [ SAMPLE_W-1:0]               stream_received;

  hrs_slot_t      [  N_SLOTS-1:0]               slot_q;
  logic           [  N_SLOTS-1:0]               slot_valid_q;

  assign head_rec = bank_rec_q[read_head];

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

  // Chirp exponent from the bank peak
  always_comb begin
    head_bitlen = '0;
    for (int position = 0; position < PEAK_W; position++) begin
      if (bank_peak_q[read_head][position]) begin
        head_bitlen = BITLEN_W'(position + 1);
      end
    end
    head_exp = W_EXP'(signed'({1'b0, head_bitlen})) - W_EXP'(W_MANT);
  end

  assign read_start = be_en && !reading_q && order_count_q != '0 && bank_ready[read_head]
                    && slot_available
                    && (!last_log2n_valid_q || head_rec.log2n == last_log2n_q || be_cbuf_drained);

  assign read_last_sample = LOG2_NMAX'((1 << read_log2n_q) - 1);
  assign read_issue = be_en && reading_q;
  assign read_block_end = read_sample_q == read_last_sample;
  assign read_chirp_end = read_block_end && read_group_q == GROUP_W'(N_GROUPS - 1);
  assign read_received = bank_received_q[read_bank_q];

  always_comb begin
    bank_release = '0;
    bank_release[read_bank_q] = read_issue && read_chirp_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q          <= 1'b0;
      read_bank_q        <= 1'b0;
      read_slot_q        <= '0;
      read_log2n_q       <= LOG2N_W'(MIN_LOG2N);
      last_log2n_q       <= '0;
      last_log2n_valid_q <= 1'b0;
      read_exp_q         <= '0;
      read_group_q       <= '0;
      read_sample_q      <= '0;
    end else if (read_start) begin
      reading_q          <= 1'b1;
      read_bank_q        <= read_head;
      read_slot_q        <= free_slot;
      read_log2n_q       <= head_rec.log2n;
      last_log2n_q       <= head_rec.log2n;
      last_log2n_valid_q <= 1'b1;
      read_exp_q         <= head_exp;
      read_group_q       <= '0;
      read_sample_q      <= '0;
    end else if (read_issue) begin
      if (read_chirp_end) begin
        reading_q <= 1'b0;
      end
      if (read_block_end) begin
        read_sample_q <= '0;
        read_group_q  <= read_group_q + GROUP_W'(1);
      end else begin
        read_sample_q <= read_sample_q + LOG2_NMAX'(1);
      end
    end
  end

  // Samples past the received count of the group's stream read as zero
  always_comb begin
    stream_received = read_received[(int'(read_group_q)*N_LANES)/RX_LANES];
    for (int lane = 0; lane < N_LANES; lane++) begin
      read_zero[lane] = SAMPLE_W'(read_sample_q) >= stream_received;
    end
  end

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
      slot_q[free_slot].flags     <= bank_flags_q[read_head];
      slot_q[free_slot].fit       <= bank_fit_q[read_head];
      slot_q[free_slot].exp_chirp <= head_exp;
      slot_q[free_slot].coef      <= bank_coef_q[read_head];
    end
  end

  assign cbuf_be_slots      = slot_q;
  assign cbuf_be_slot_valid = slot_valid_q;

  // ==========================================================================
  // RAMs
  // ==========================================================================

  logic [N_BANKS-1:0][N_CHANNELS-1:0][WORD_W-1:0] ram_rdata;
  logic [N_BANKS-1:0][N_CHANNELS-1:0]             ram_read;

  always_comb begin
    ram_read = '0;
    for (int lane = 0; lane < N_LANES; lane++) begin
      ram_read[read_bank_q][int'(read_group_q)*N_LANES+lane] = read_issue && !read_zero[lane];
    end
  end

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_ram_bank
    for (genvar channel = 0; channel < N_CHANNELS; channel++) begin : g_ram_channel
      hrs_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (write_en[bank][channel] | ram_read[bank][channel]),
          .ram_we   (write_en[bank][channel]),
          .ram_addr (write_en[bank][channel] ? write_addr[channel] : read_sample_q),
          .ram_wdata(write_word[channel]),
          .ram_rdata(ram_rdata[bank][channel])
      );
    end
  end

  // ==========================================================================
  // Output stage
  // ==========================================================================

  logic                        out_valid_q;
  logic                        out_bank_q;
  logic          [N_LANES-1:0] out_zero_q;
  hrs_block_sb_t               out_sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_bank_q  <= 1'b0;
      out_zero_q  <= '0;
      out_sb_q    <= '0;
    end else if (be_en) begin
      out_valid_q <= read_issue;
      if (read_issue) begin
        out_bank_q          <= read_bank_q;
        out_zero_q          <= read_zero;
        out_sb_q.first      <= read_sample_q == '0;
        out_sb_q.last       <= read_block_end;
        out_sb_q.chirp_last <= read_group_q == GROUP_W'(N_GROUPS - 1);
        out_sb_q.slot       <= read_slot_q;
        out_sb_q.fit_id     <= slot_q[read_slot_q].fit.fit_id;
        out_sb_q.group      <= CHANNEL_W'(read_group_q);
        out_sb_q.log2n      <= read_log2n_q;
        out_sb_q.exponent   <= read_exp_q;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      hrs_cbuf_word_t word;
      word = ram_rdata[out_bank_q][int'(out_sb_q.group)*N_LANES+lane];
      cbuf_be_data[lane].i = out_zero_q[lane] ? '0 : word.i;
      cbuf_be_data[lane].q = out_zero_q[lane] ? '0 : word.q;
      cbuf_be_clip[lane] = out_zero_q[lane] ? 1'b0 : word.clip;
    end
  end

  assign cbuf_be_valid = out_valid_q;
  assign cbuf_be_sb    = out_sb_q;

  // ==========================================================================
  // Status
  // ==========================================================================

  always_comb begin
    cbuf_regs_window_busy = '0;
    cbuf_regs_basis_busy  = '0;
    for (int bank = 0; bank < N_BANKS; bank++) begin
      cbuf_regs_banks_busy[bank] = bank_state_q[bank] != BANK_FREE;
      if (bank_state_q[bank] != BANK_FREE) begin
        cbuf_regs_window_busy[bank_rec_q[bank].window_bank] = 1'b1;
        cbuf_regs_basis_busy[bank_rec_q[bank].basis_bank]   = 1'b1;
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
