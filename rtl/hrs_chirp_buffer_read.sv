// ----------------------------------------------------------------------------
// hrs_chirp_buffer_read.sv : chirp buffer fetch, read-ahead and back-end port
// ----------------------------------------------------------------------------

module hrs_chirp_buffer_read
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_STREAMS = 4,
    parameter int N_LANES = 2,
    parameter int LOG2_NMAX = 11
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              be_en,
    output logic                                              cbuf_be_valid,
    output hrs_cond_sample_t [     N_LANES-1:0]               cbuf_be_data,
    output logic             [     N_LANES-1:0]               cbuf_be_clip,
    output hrs_block_sb_t                                     cbuf_be_sb,
    input  logic                                              cbuf_read_phase,
    input  logic                                              entries_read_start,
    input  logic             [CBUF_ENTRY_W-1:0]               entries_head_entry,
    input  logic             [   LOG2_NMAX-1:0]               entries_read_head_base,
    input  logic             [     LOG2_NMAX:0]               entries_read_head_end,
    input  logic             [   N_STREAMS-1:0][SAMPLE_W-1:0] entries_read_head_received,
    input  logic             [     LOG2N_W-1:0]               entries_read_head_log2n,
    input  logic             [     LOG2_NMAX:0]               entries_read_head_size,
    input  logic signed      [       W_EXP-1:0]               entries_read_head_exp,
    input  logic             [    FIT_ID_W-1:0]               entries_read_head_fit_id,
    input  logic             [   LOG2_NMAX+1:0]               entries_read_head_gap,
    input  logic             [      SLOT_W-1:0]               entries_read_free_slot,
    output logic                                              read_entries_fetch_active_q,
    output logic                                              read_fetch_done,
    output logic             [CBUF_ENTRY_W-1:0]               read_entries_fetch_entry_q,
    output logic             [     LOG2_NMAX:0]               read_write_fetch_end_q,
    output logic                                              read_entries_hand_valid_q,
    output logic             [   LOG2_NMAX-1:0]               read_ram_addr,
    output logic             [  N_CHANNELS-1:0]               read_ram_en,
    input  hrs_cbuf_word_t   [  N_CHANNELS-1:0][         1:0] ram_read_data
);

  localparam int ADDR_W = LOG2_NMAX;
  localparam int PTR_W = LOG2_NMAX + 1;
  localparam int WORD_W = $bits(hrs_cbuf_word_t);
  localparam int PAIR_W = 2 * WORD_W;
  localparam int RX_LANES = REF_LANE;
  localparam int N_GROUPS = N_CHANNELS / N_LANES;
  localparam int GROUP_W = N_GROUPS > 1 ? $clog2(N_GROUPS) : 1;
  localparam int AHEAD_SAMPLES = 4;
  localparam int AHEAD_W = 3;
  localparam int GAP_W = LOG2_NMAX + 2;

  // ==========================================================================
  // Fetch: one word per lane on even cycles into the read-ahead
  // ==========================================================================

  logic [  GROUP_W-1:0]               fetch_group_q;
  logic [   ADDR_W-1:0]               fetch_word_q;
  logic [   ADDR_W-1:0]               fetch_last_word_q;
  logic [   ADDR_W-1:0]               fetch_base_q;
  logic [N_STREAMS-1:0][SAMPLE_W-1:0] fetch_received_q;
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

  assign read_ram_addr = fetch_base_q + fetch_word_q;
  assign fetch_sample = SAMPLE_W'({fetch_word_q, 1'b0});
  assign fetch_received = fetch_received_q[(int'(fetch_group_q)*N_LANES)/RX_LANES];
  assign fetch_keep[0] = fetch_sample < fetch_received;
  assign fetch_keep[1] = fetch_sample + SAMPLE_W'(1) < fetch_received;

  // Room for a word once this cycle's sample has left
  assign fetch_room = ahead_samples_q - AHEAD_W'(take_now) <= AHEAD_W'(AHEAD_SAMPLES - 2);
  assign fetch_issue = read_entries_fetch_active_q && cbuf_read_phase && fetch_room;
  assign fetch_block_end = fetch_word_q == fetch_last_word_q;
  assign fetch_chirp_end = fetch_block_end && fetch_group_q == GROUP_W'(N_GROUPS - 1);
  assign read_fetch_done = fetch_issue && fetch_chirp_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_entries_fetch_active_q <= 1'b0;
      read_entries_fetch_entry_q  <= '0;
      fetch_group_q               <= '0;
      fetch_word_q                <= '0;
      fetch_f1_q                  <= 1'b0;
      fetch_keep_f1_q             <= '0;
      fetch_group_f1_q            <= '0;
    end else begin
      fetch_f1_q <= fetch_issue;
      if (fetch_issue) begin
        fetch_keep_f1_q  <= fetch_keep;
        fetch_group_f1_q <= fetch_group_q;
      end
      if (entries_read_start) begin
        read_entries_fetch_active_q <= 1'b1;
        read_entries_fetch_entry_q <= entries_head_entry;
        fetch_group_q <= '0;
        fetch_word_q <= '0;
      end else if (fetch_issue) begin
        if (fetch_chirp_end) begin
          read_entries_fetch_active_q <= 1'b0;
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
    if (entries_read_start) begin
      fetch_base_q           <= entries_read_head_base;
      read_write_fetch_end_q <= entries_read_head_end;
      fetch_received_q       <= entries_read_head_received;
      fetch_last_word_q      <= ADDR_W'((entries_read_head_size >> 1) - PTR_W'(1));
    end
  end

  // ==========================================================================
  // RAM read port
  // ==========================================================================

  always_comb begin
    for (int channel = 0; channel < N_CHANNELS; channel++) begin
      read_ram_en[channel] = fetch_issue && fetch_keep[0] && int'(fetch_group_q) == channel / N_LANES;
    end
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
        word = ram_read_data[int'(fetch_group_f1_q)*N_LANES+lane];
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

  assign out_start = !out_active_q && read_entries_hand_valid_q && idle_q >= hand_gap_q;
  assign take_now = be_en && ahead_samples_q != '0 && (out_active_q || out_start);
  assign take_sample = out_active_q ? out_sample_q : '0;
  assign take_group = out_active_q ? out_group_q : '0;
  assign take_last = out_active_q ? out_last_q : hand_last_q;
  assign take_block_end = take_sample == take_last;
  assign take_chirp_end = take_block_end && take_group == GROUP_W'(N_GROUPS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_entries_hand_valid_q <= 1'b0;
      out_active_q              <= 1'b0;
      out_sample_q              <= '0;
      out_group_q               <= '0;
      idle_q                    <= '1;
    end else begin
      if (entries_read_start) begin
        read_entries_hand_valid_q <= 1'b1;
      end else if (take_now && !out_active_q) begin
        read_entries_hand_valid_q <= 1'b0;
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
    if (entries_read_start) begin
      hand_slot_q   <= entries_read_free_slot;
      hand_log2n_q  <= entries_read_head_log2n;
      hand_last_q   <= LOG2_NMAX'(entries_read_head_size - PTR_W'(1));
      hand_exp_q    <= entries_read_head_exp;
      hand_fit_id_q <= entries_read_head_fit_id;
      hand_gap_q    <= entries_read_head_gap;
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

endmodule
