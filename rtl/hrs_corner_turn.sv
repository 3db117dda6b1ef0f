// ----------------------------------------------------------------------------
// hrs_corner_turn.sv : tile buffer, alignment, block-order read and window
// ----------------------------------------------------------------------------

module hrs_corner_turn
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2,
    parameter int TILE_WORDS = TILE_WORDS_PER_CHANNEL * N_CHANNELS,
    parameter int TILE_BINS  = MAX_TILE_BINS
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  hrs_job_run_t                                    job_run              [JOB_COPIES],
    output logic           [              1:0]              turn_fetch_half_free,
    input  logic                                            fetch_turn_beat_valid,
    input  hrs_tile_beat_t                                  fetch_turn_beat,
    input  logic           [FP_AXI_DATA_W-1:0]              fetch_turn_beat_data,
    input  logic                                            fetch_turn_tile_valid,
    input  logic                                            fetch_turn_tile_half,
    input  hrs_tile_t                                       fetch_turn_tile,
    input  logic                                            cell_dop_en,
    output logic           [              9:0]              turn_regs_win_addr,
    input  logic           [     W_DWCOEF-1:0]              regs_turn_win_coef,
    output logic                                            turn_fft_valid,
    output logic           [      N_LANES-1:0][2*W_DIN-1:0] turn_fft_data,
    output hrs_dop_sb_t                                     turn_fft_sb,
    output logic                                            turn_job_lookup_copy,
    output logic           [      CHIRP_W-1:0]              turn_job_lookup_chirp,
    input  logic                                            job_turn_lookup_used
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int N_GROUPS = N_CHANNELS / N_LANES;
  localparam int GROUP_W = N_GROUPS > 1 ? $clog2(N_GROUPS) : 1;
  localparam int LANE_BITS = $clog2(N_LANES);
  localparam int LANE_W = N_LANES > 1 ? LANE_BITS : 1;
  localparam int WORD_W = 2 * W_TILE;
  localparam int ROW_BITS = 2 * WORD_W;

  // A bank row holds the words of bins 2m and 2m + 1 of one beat, so a bank
  // is picked by the pair m = bit 1 of the bin and by the lane
  localparam int BANK_DEPTH = TILE_WORDS / (4 * N_LANES);
  localparam int BANK_ADDR_W = BANK_DEPTH > 1 ? $clog2(BANK_DEPTH) : 1;
  localparam int STRIDE_W = CHIRP_COUNT_W + GROUP_W;
  localparam int OFFSET_W = STRIDE_W + TILE_BEAT_W;

  localparam int TILE_BEATS = TILE_BINS / 4;
  localparam int BIN_INDEX_W = $clog2(TILE_BINS);
  localparam int BEAT_ROW_W = TILE_BEATS > 1 ? $clog2(TILE_BEATS) : 1;
  localparam int BITLEN_W = $clog2(W_TILE + 1);
  localparam int SIZE_W = LOG2_NDMAX + 1;
  localparam int SAMPLE_W = LOG2_NDMAX;

  // Alignment: y = w >>> (s - 1), or w shifted left by 1 - s up to LEFT_MAX,
  // then (y + 1) >>> 1. A left shift of W_TILE + 1 saturates any non-zero w.
  localparam int LEFT_MAX = W_TILE + 1;
  localparam int SHIFT_AMT_W = $clog2(LEFT_MAX + 1);
  localparam int PRE_W = W_RANGE + LEFT_MAX;
  localparam int TILE_SAT = 2 ** (W_TILE - 1) - 1;
  localparam logic signed [PRE_W-1:0] PRE_HIGH = PRE_W'(2 * TILE_SAT + 1);
  localparam logic signed [PRE_W-1:0] PRE_LOW = PRE_W'(-2 * TILE_SAT - 2);
  localparam int W_SHIFT_IN = SHIFT_W;
  localparam logic signed [W_SHIFT_IN-1:0] SHIFT_ZERO = W_SHIFT_IN'(33);

  // Window product, split at PART_W bits of the shifted word
  localparam int PART_W = W_TILE / 2;
  localparam int W_COEF_S = W_DWCOEF + 1;
  localparam int W_PART_HI = W_TILE - PART_W + W_COEF_S;
  localparam int W_PART_LO = PART_W + 1 + W_COEF_S;
  localparam int W_PROD = W_TILE + W_COEF_S;

  // ==========================================================================
  // Half ownership
  // ==========================================================================

  // held_q: from the tile's arrival until its last sample has left r3.
  // ready_q: from the end of the write pipeline until the same release.
  logic [1:0] held_q;
  // Only the checker and the proof read the readable state
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] ready_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       release_valid;
  logic       release_half;
  logic       queue_push;

  assign turn_fetch_half_free = ~held_q;

  // ==========================================================================
  // Write side, w1: beat registered
  // ==========================================================================

  logic                                            beat_valid_w1;
  logic                                            half_w1;
  logic        [     LANE_W-1:0]                   lane_w1;
  logic        [TILE_BEAT_W-1:0]                   beat_w1;
  logic                                            error_w1;
  logic signed [            3:0][1:0][W_RANGE-1:0] range_w1;
  logic                                            left_w1;
  logic                                            zero_w1;
  logic        [SHIFT_AMT_W-1:0]                   amount_w1;
  logic        [   STRIDE_W-1:0]                   stride_w1;
  logic        [   OFFSET_W-1:0]                   low_w1;
  logic signed [ W_SHIFT_IN-1:0]                   beat_shift;
  logic signed [ W_SHIFT_IN+1:0]                   left_amount;

  assign beat_shift  = fetch_turn_beat.shift;
  assign left_amount = (W_SHIFT_IN + 2)'(1) - (W_SHIFT_IN + 2)'(beat_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_w1 <= 1'b0;
    end else begin
      beat_valid_w1 <= fetch_turn_beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_turn_beat_valid) begin
      half_w1  <= fetch_turn_beat.half;
      lane_w1  <= LANE_W'(fetch_turn_beat.channel & FP_CHANNEL_W'(N_LANES - 1));
      beat_w1  <= fetch_turn_beat.beat;
      error_w1 <= fetch_turn_beat.error;
      range_w1 <= fetch_turn_beat_data;
      zero_w1  <= beat_shift >= SHIFT_ZERO;
      left_w1  <= beat_shift <= 0;
      if (beat_shift > 0) begin
        amount_w1 <= SHIFT_AMT_W'(beat_shift - 1);
      end else if (left_amount > (W_SHIFT_IN + 2)'(LEFT_MAX)) begin
        amount_w1 <= SHIFT_AMT_W'(LEFT_MAX);
      end else begin
        amount_w1 <= SHIFT_AMT_W'(left_amount);
      end
      stride_w1 <= STRIDE_W'(job_run[fetch_turn_beat.copy].chirps) * STRIDE_W'(N_GROUPS);
      low_w1 <= OFFSET_W'(fetch_turn_beat.chirp) * OFFSET_W'(N_GROUPS)
          + OFFSET_W'(fetch_turn_beat.channel >> LANE_BITS);
    end
  end

  // ==========================================================================
  // Write side, w2: shift and address product
  // ==========================================================================

  logic                                          beat_valid_w2;
  logic                                          half_w2;
  logic        [     LANE_W-1:0]                 lane_w2;
  logic        [TILE_BEAT_W-1:0]                 beat_w2;
  logic signed [            3:0][1:0][PRE_W-1:0] pre_w2;
  logic        [   OFFSET_W-1:0]                 offset_w2;
  logic        [   OFFSET_W-1:0]                 low_w2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_w2 <= 1'b0;
    end else begin
      beat_valid_w2 <= beat_valid_w1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_w1) begin
      half_w2   <= half_w1;
      lane_w2   <= lane_w1;
      beat_w2   <= beat_w1;
      offset_w2 <= OFFSET_W'(beat_w1) * OFFSET_W'(stride_w1);
      low_w2    <= low_w1;
      for (int word = 0; word < 4; word++) begin
        for (int part = 0; part < 2; part++) begin
          if (zero_w1) begin
            pre_w2[word][part] <= '0;
          end else if (left_w1) begin
            pre_w2[word][part] <= PRE_W'($signed(range_w1[word][part])) <<< amount_w1;
          end else begin
            pre_w2[word][part] <= PRE_W'($signed(range_w1[word][part]) >>> amount_w1);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Write side, w3: rounding, saturation, RAM write
  // ==========================================================================

  logic                                           beat_valid_w3;
  logic                                           half_w3;
  logic        [     LANE_W-1:0]                  lane_w3;
  logic        [TILE_BEAT_W-1:0]                  beat_w3;
  logic signed [            3:0][1:0][W_TILE-1:0] aligned_w3;

  // The bounds are compared on y, so the compares run beside the add
  function automatic logic [W_TILE-1:0] round_saturate(input logic signed [PRE_W-1:0] pre);
    logic signed [W_TILE+1:0] narrow;
    logic        [W_TILE-1:0] result;
    narrow = pre[W_TILE+1:0];
    narrow = narrow + 1;
    if (pre >= PRE_HIGH) begin
      result = W_TILE'(TILE_SAT);
    end else if (pre <= PRE_LOW) begin
      result = W_TILE'(-TILE_SAT);
    end else begin
      result = W_TILE'(narrow >>> 1);
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_w3 <= 1'b0;
    end else begin
      beat_valid_w3 <= beat_valid_w2;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_w2) begin
      half_w3 <= half_w2;
      lane_w3 <= lane_w2;
      beat_w3 <= beat_w2;
      for (int word = 0; word < 4; word++) begin
        for (int part = 0; part < 2; part++) begin
          aligned_w3[word][part] <= round_saturate(pre_w2[word][part]);
        end
      end
    end
  end

  // ==========================================================================
  // Write side, w4: magnitudes and bin peaks
  // ==========================================================================

  logic                                                      beat_valid_w4;
  logic                                                      half_w4;
  logic [TILE_BEAT_W-1:0]                                    beat_w4;
  logic [            3:0][    W_TILE-2:0]                    magnitude_w4;
  logic [            1:0][TILE_BEATS-1:0][3:0][BITLEN_W-1:0] peak_bits_q;
  logic [            1:0]                                    read_error_q;

  function automatic logic [W_TILE-2:0] magnitude(input logic signed [W_TILE-1:0] value);
    return value[W_TILE-1] ? (W_TILE - 1)'(-value) : (W_TILE - 1)'(value);
  endfunction

  function automatic logic [BITLEN_W-1:0] bit_length(input logic [W_TILE-2:0] value);
    logic [BITLEN_W-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < W_TILE - 1; bit_index++) begin
      if (value[bit_index]) begin
        length = BITLEN_W'(bit_index + 1);
      end
    end
    return length;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_w4 <= 1'b0;
    end else begin
      beat_valid_w4 <= beat_valid_w3;
    end
  end

  // The bit length of the largest magnitude is that of their bitwise or
  always_ff @(posedge clk) begin
    if (beat_valid_w3) begin
      half_w4 <= half_w3;
      beat_w4 <= beat_w3;
      for (int word = 0; word < 4; word++) begin
        magnitude_w4[word] <= magnitude(aligned_w3[word][0]) | magnitude(aligned_w3[word][1]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_bits_q  <= '0;
      read_error_q <= '0;
    end else begin
      if (release_valid) begin
        peak_bits_q[release_half]  <= '0;
        read_error_q[release_half] <= 1'b0;
      end
      if (beat_valid_w1 && error_w1) begin
        read_error_q[half_w1] <= 1'b1;
      end
      if (beat_valid_w4 && int'(beat_w4) < TILE_BEATS) begin
        for (int word = 0; word < 4; word++) begin
          logic [BITLEN_W-1:0] length;
          length = bit_length(magnitude_w4[word]);
          if (length > peak_bits_q[half_w4][BEAT_ROW_W'(beat_w4)][word]) begin
            peak_bits_q[half_w4][BEAT_ROW_W'(beat_w4)][word] <= length;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Tile arrivals, through the same four stages
  // ==========================================================================

  localparam int QUEUE_W = 1 + $bits(hrs_tile_t);

  logic      [4:1] tile_valid_w;
  logic      [4:1] tile_half_w;
  hrs_tile_t       tile_w       [4:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_valid_w <= '0;
    end else begin
      tile_valid_w <= {tile_valid_w[3:1], fetch_turn_tile_valid};
    end
  end

  always_ff @(posedge clk) begin
    tile_half_w <= {tile_half_w[3:1], fetch_turn_tile_half};
    tile_w[1]   <= fetch_turn_tile;
    for (int stage = 2; stage <= 4; stage++) begin
      tile_w[stage] <= tile_w[stage-1];
    end
  end

  assign queue_push = tile_valid_w[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= '0;
      ready_q <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (release_valid && release_half == 1'(half)) begin
          held_q[half]  <= 1'b0;
          ready_q[half] <= 1'b0;
        end
        if (fetch_turn_tile_valid && fetch_turn_tile_half == 1'(half)) begin
          held_q[half] <= 1'b1;
        end
        if (queue_push && tile_half_w[4] == 1'(half)) begin
          ready_q[half] <= 1'b1;
        end
      end
    end
  end

  // Readable tiles in arrival order
  logic                    queue_pop;
  logic      [QUEUE_W-1:0] queue_head;
  logic                    queue_empty;
  logic                    head_half;
  hrs_tile_t               head_tile;
  // Two tiles at most are held, so the queue is never full at a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    queue_full;
  logic                    queue_almost_full;
  logic      [        1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hrs_fifo #(
      .DEPTH      (2),
      .WIDTH      (QUEUE_W),
      .ALMOST_FULL(1)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (queue_push),
      .fifo_push_data  ({tile_half_w[4], tile_w[4]}),
      .fifo_full       (queue_full),
      .fifo_almost_full(queue_almost_full),
      .fifo_pop        (queue_pop),
      .fifo_pop_data   (queue_head),
      .fifo_empty      (queue_empty),
      .fifo_count      (queue_count)
  );

  assign {head_half, head_tile} = queue_head;

  // ==========================================================================
  // Read side, r0: bin, slot, group and sample counters
  // ==========================================================================

  logic                                       valid_r0;
  logic                                       half_r0;
  logic         [       COPY_W-1:0]           copy_r0;
  logic         [  BIN_INDEX_W-1:0]           bin_r0;
  logic         [ SLOT_COUNT_W-1:0]           slot_r0;
  logic         [      GROUP_W-1:0]           group_r0;
  logic         [     SAMPLE_W-1:0]           sample_r0;
  logic         [      CHIRP_W-1:0]           chirp_r0;
  logic         [     OFFSET_W-1:0]           addr_r0;
  logic         [     OFFSET_W-1:0]           slot_addr_r0;
  logic         [     OFFSET_W-1:0]           quad_r0;
  logic         [  BIN_INDEX_W-1:0]           tile_bin_last_q;
  logic         [        ROW_W-1:0]           tile_row_q;
  logic                                       tile_last_q;
  logic         [CHIRP_COUNT_W-1:0]           tile_limit_q;
  logic         [    ND_LOG2_W-1:0]           tile_log2nd_q;
  logic         [     SAMPLE_W-1:0]           tile_sample_last_q;
  logic         [       SIZE_W-1:0]           tile_size_q;
  logic         [     STRIDE_W-1:0]           tile_stride_q;
  logic         [ SLOT_COUNT_W-1:0]           tile_slot_last_q;
  logic         [ SLOT_COUNT_W-1:0]           tile_chirp_step_q;
  logic         [     OFFSET_W-1:0]           tile_sample_step_q;
  logic         [    MAX_SLOTS-1:0][TX_W-1:0] tile_slot_tx_q;
  logic                                       tile_bank_q;
  logic signed  [       W_FEXP-1:0]           tile_exp_q;
  logic         [       SIZE_W-1:0]           last_size_q;
  logic         [       SIZE_W-1:0]           idle_q;
  logic                                       gap_ok;
  logic                                       issue_r0;
  logic                                       sample_end_r0;
  logic                                       group_end_r0;
  logic                                       slot_end_r0;
  logic                                       bin_end_r0;
  logic                                       tile_end_r0;
  logic                                       tile_start;
  logic                                       head_tdm;
  logic         [ SLOT_COUNT_W-1:0]           head_slots;
  // A tile needs a few fields of its job
  /* verilator lint_off UNUSEDSIGNAL */
  hrs_job_run_t                               head_run;
  /* verilator lint_on UNUSEDSIGNAL */

  // A smaller block waits until the FFT has had N1 - N2 idle advances
  assign gap_ok = tile_size_q >= last_size_q || idle_q >= last_size_q - tile_size_q;
  assign issue_r0 = valid_r0 && gap_ok;
  assign sample_end_r0 = sample_r0 == tile_sample_last_q;
  assign group_end_r0 = group_r0 == GROUP_W'(N_GROUPS - 1);
  assign slot_end_r0 = slot_r0 == tile_slot_last_q;
  assign bin_end_r0 = bin_r0 == tile_bin_last_q;
  assign tile_end_r0 = sample_end_r0 && group_end_r0 && slot_end_r0 && bin_end_r0;
  assign tile_start = !queue_empty && (!valid_r0 || (cell_dop_en && issue_r0 && tile_end_r0));
  assign queue_pop = tile_start;
  assign head_run = job_run[head_tile.copy];

  // Plain and DDMA tiles are read as one slot of chirps n, and their slot
  // table is taken as zero, so the vgroup sum below needs no mode
  assign head_tdm = head_run.mode == MODE_TDM;
  assign head_slots = head_tdm ? head_run.slots : SLOT_COUNT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r0           <= 1'b0;
      half_r0            <= 1'b0;
      copy_r0            <= '0;
      bin_r0             <= '0;
      slot_r0            <= '0;
      group_r0           <= '0;
      sample_r0          <= '0;
      chirp_r0           <= '0;
      addr_r0            <= '0;
      slot_addr_r0       <= '0;
      quad_r0            <= '0;
      tile_bin_last_q    <= '0;
      tile_row_q         <= '0;
      tile_last_q        <= 1'b0;
      tile_limit_q       <= '0;
      tile_log2nd_q      <= '0;
      tile_sample_last_q <= '0;
      tile_size_q        <= '0;
      tile_stride_q      <= '0;
      tile_slot_last_q   <= '0;
      tile_chirp_step_q  <= '0;
      tile_sample_step_q <= '0;
      tile_slot_tx_q     <= '0;
      tile_bank_q        <= 1'b0;
      tile_exp_q         <= '0;
    end else if (tile_start) begin
      valid_r0           <= 1'b1;
      half_r0            <= head_half;
      copy_r0            <= head_tile.copy;
      bin_r0             <= '0;
      slot_r0            <= '0;
      group_r0           <= '0;
      sample_r0          <= '0;
      chirp_r0           <= '0;
      addr_r0            <= '0;
      slot_addr_r0       <= '0;
      quad_r0            <= '0;
      tile_bin_last_q    <= BIN_INDEX_W'(head_tile.bin_count - 1'b1);
      tile_row_q         <= head_tile.row_first;
      tile_last_q        <= head_tile.last;
      tile_limit_q       <= head_tdm ? head_run.slot_chirps : head_run.chirps;
      tile_log2nd_q      <= head_run.log2nd;
      tile_sample_last_q <= SAMPLE_W'((SIZE_W'(1) << head_run.log2nd) - 1'b1);
      tile_size_q        <= SIZE_W'(1) << head_run.log2nd;
      tile_stride_q      <= STRIDE_W'(head_run.chirps) * STRIDE_W'(N_GROUPS);
      tile_slot_last_q   <= head_slots - 1'b1;
      tile_chirp_step_q  <= head_slots;
      tile_sample_step_q <= OFFSET_W'(head_slots) * OFFSET_W'(N_GROUPS);
      tile_slot_tx_q     <= head_tdm ? head_run.slot_tx : '0;
      tile_bank_q        <= head_run.win_bank;
      tile_exp_q         <= head_run.frame_exp;
    end else if (cell_dop_en && issue_r0) begin
      if (tile_end_r0) begin
        valid_r0 <= 1'b0;
      end

      // A sample steps T C / P rows, from chirp n T + t to the next chirp
      // of its slot. A new group starts again from chirp t, a new slot from
      // chirp t + 1
      if (!sample_end_r0) begin
        sample_r0 <= sample_r0 + 1'b1;
        chirp_r0  <= chirp_r0 + CHIRP_W'(tile_chirp_step_q);
        addr_r0   <= addr_r0 + tile_sample_step_q;
      end else if (!group_end_r0) begin
        sample_r0 <= '0;
        group_r0  <= group_r0 + 1'b1;
        chirp_r0  <= CHIRP_W'(slot_r0);
        addr_r0   <= slot_addr_r0 + OFFSET_W'(group_r0) + 1'b1;
      end else if (!slot_end_r0) begin
        sample_r0    <= '0;
        group_r0     <= '0;
        slot_r0      <= slot_r0 + 1'b1;
        chirp_r0     <= CHIRP_W'(slot_r0) + 1'b1;
        slot_addr_r0 <= slot_addr_r0 + OFFSET_W'(N_GROUPS);
        addr_r0      <= slot_addr_r0 + OFFSET_W'(N_GROUPS);
      end else begin
        sample_r0 <= '0;
        group_r0  <= '0;
        slot_r0   <= '0;
        chirp_r0  <= '0;
        bin_r0    <= bin_r0 + 1'b1;
        if (bin_r0[1:0] == 2'd3) begin
          quad_r0      <= quad_r0 + OFFSET_W'(tile_stride_q);
          slot_addr_r0 <= quad_r0 + OFFSET_W'(tile_stride_q);
          addr_r0      <= quad_r0 + OFFSET_W'(tile_stride_q);
        end else begin
          slot_addr_r0 <= quad_r0;
          addr_r0      <= quad_r0;
        end
      end
    end
  end

  // Idle advances since the last sample, up to the largest size
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_size_q <= '0;
      idle_q      <= '0;
    end else if (cell_dop_en) begin
      if (issue_r0) begin
        last_size_q <= tile_size_q;
        idle_q      <= '0;
      end else if (idle_q != SIZE_W'(2 ** LOG2_NDMAX)) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  // Lookups, answered one cycle later
  assign turn_job_lookup_copy  = copy_r0;
  assign turn_job_lookup_chirp = chirp_r0;
  assign turn_regs_win_addr    = {tile_bank_q, 9'(sample_r0)};

  // ==========================================================================
  // Read side, r1: lookup answers
  // ==========================================================================

  logic                                        valid_r1;
  logic                                        fresh_r1;
  logic                                        half_r1;
  logic                                        pair_r1;
  logic                                        pick_r1;
  logic                                        in_range_r1;
  logic                                        tile_end_r1;
  logic        [    BANK_ADDR_W-1:0]           addr_r1;
  logic        [       BITLEN_W-1:0]           shift_r1;
  hrs_dop_sb_t                                 sb_r1;
  logic                                        used_hold_r1;
  logic        [       W_DWCOEF-1:0]           coef_hold_r1;
  logic                                        used_r1;
  logic        [       W_DWCOEF-1:0]           coef_r1;
  logic        [       BITLEN_W-1:0]           peak_bits_r0;
  logic        [       BITLEN_W-1:0]           shift_r0;
  hrs_dop_sb_t                                 sb_r0;
  logic        [           TX_W-1:0]           slot_tx_r0;
  logic        [2**SLOT_COUNT_W-1:0][TX_W-1:0] slot_table;

  // Slots past the table exist only in rejected jobs, and read as zero
  assign slot_table = {((2 ** SLOT_COUNT_W - MAX_SLOTS) * TX_W)'(0), tile_slot_tx_q};
  assign slot_tx_r0 = slot_table[slot_r0];
  assign peak_bits_r0 = peak_bits_q[half_r0][BEAT_ROW_W'({1'b0, bin_r0}>>2)][bin_r0[1:0]];
  assign shift_r0 = peak_bits_r0 != '0 && peak_bits_r0 <= BITLEN_W'(TILE_ALIGN)
      ? BITLEN_W'(TILE_ALIGN) - peak_bits_r0 : '0;

  always_comb begin
    sb_r0            = '0;
    sb_r0.first      = sample_r0 == '0;
    sb_r0.last       = sample_end_r0;
    sb_r0.row_first  = slot_r0 == '0 && group_r0 == '0;
    sb_r0.row_last   = slot_end_r0 && group_end_r0;
    sb_r0.job_last   = tile_last_q && bin_end_r0;
    sb_r0.read_error = read_error_q[half_r0];
    sb_r0.copy       = copy_r0;
    sb_r0.row        = tile_row_q + ROW_W'(bin_r0);
    sb_r0.vgroup     = VGROUP_W'(slot_tx_r0) * VGROUP_W'(N_GROUPS) + VGROUP_W'(group_r0);
    sb_r0.slot       = TX_W'(slot_r0);
    sb_r0.log2n      = tile_log2nd_q;
    sb_r0.exponent   = tile_exp_q - W_FEXP'(shift_r0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
      fresh_r1 <= 1'b0;
    end else begin
      fresh_r1 <= cell_dop_en;
      if (cell_dop_en) begin
        valid_r1 <= issue_r0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      half_r1     <= half_r0;
      pair_r1     <= bin_r0[1];
      pick_r1     <= bin_r0[0];
      in_range_r1 <= CHIRP_COUNT_W'(sample_r0) < tile_limit_q;
      tile_end_r1 <= tile_end_r0;
      addr_r1     <= BANK_ADDR_W'(addr_r0);
      shift_r1    <= shift_r0;
      sb_r1       <= sb_r0;
    end
  end

  // The answers belong to r1 only in its first cycle, so they are kept
  always_ff @(posedge clk) begin
    if (fresh_r1) begin
      used_hold_r1 <= job_turn_lookup_used;
      coef_hold_r1 <= regs_turn_win_coef;
    end
  end

  assign used_r1 = fresh_r1 ? job_turn_lookup_used : used_hold_r1;
  assign coef_r1 = fresh_r1 ? regs_turn_win_coef : coef_hold_r1;

  // ==========================================================================
  // Read side, r2: RAM read
  // ==========================================================================

  logic                       valid_r2;
  logic                       read_r2;
  logic                       half_r2;
  logic                       pair_r2;
  logic                       pick_r2;
  logic                       tile_end_r2;
  logic        [BITLEN_W-1:0] shift_r2;
  logic        [W_DWCOEF-1:0] coef_r2;
  hrs_dop_sb_t                sb_r2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r2 <= 1'b0;
      read_r2  <= 1'b0;
    end else if (cell_dop_en) begin
      valid_r2 <= valid_r1;
      read_r2  <= valid_r1 && in_range_r1 && used_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      half_r2     <= half_r1;
      pair_r2     <= pair_r1;
      pick_r2     <= pick_r1;
      tile_end_r2 <= tile_end_r1;
      shift_r2    <= shift_r1;
      coef_r2     <= coef_r1;
      sb_r2       <= sb_r1;
    end
  end

  // ==========================================================================
  // Tile RAM banks
  // ==========================================================================

  // One address register per half feeds its banks straight from a flop. A
  // half is either written or read, so the write side and the read side
  // never load the same register in one cycle.
  logic [1:0][BANK_ADDR_W-1:0] bank_addr_q;

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      if (beat_valid_w2 && half_w2 == 1'(half)) begin
        bank_addr_q[half] <= BANK_ADDR_W'(offset_w2 + low_w2);
      end else if (cell_dop_en && valid_r1 && half_r1 == 1'(half)) begin
        bank_addr_q[half] <= addr_r1;
      end
    end
  end

  logic [1:0][1:0][N_LANES-1:0]               bank_write;
  logic [1:0][1:0][N_LANES-1:0]               bank_read;
  logic [1:0][1:0][N_LANES-1:0][ROW_BITS-1:0] bank_rdata;

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar pair = 0; pair < 2; pair++) begin : g_pair
      for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
        assign bank_write[half][pair][lane] = beat_valid_w3 && half_w3 == 1'(half)
            && lane_w3 == LANE_W'(lane);
        assign bank_read[half][pair][lane] = cell_dop_en && valid_r2 && read_r2
            && half_r2 == 1'(half) && pair_r2 == 1'(pair);

        hrs_ram_sp #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(ROW_BITS)
        ) u_bank (
            .clk      (clk),
            .ram_en   (bank_write[half][pair][lane] || bank_read[half][pair][lane]),
            .ram_we   (bank_write[half][pair][lane]),
            .ram_addr (bank_addr_q[half]),
            .ram_wdata({aligned_w3[2*pair+1], aligned_w3[2*pair]}),
            .ram_rdata(bank_rdata[half][pair][lane])
        );
      end
    end
  end

  // ==========================================================================
  // Read side, r3: word of the bank and half
  // ==========================================================================

  logic                       valid_r3;
  logic                       read_r3;
  logic                       half_r3;
  logic                       pair_r3;
  logic                       pick_r3;
  logic                       tile_end_r3;
  logic        [BITLEN_W-1:0] shift_r3;
  logic        [W_DWCOEF-1:0] coef_r3;
  hrs_dop_sb_t                sb_r3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r3    <= 1'b0;
      read_r3     <= 1'b0;
      tile_end_r3 <= 1'b0;
    end else if (cell_dop_en) begin
      valid_r3    <= valid_r2;
      read_r3     <= read_r2;
      tile_end_r3 <= valid_r2 && tile_end_r2;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      half_r3  <= half_r2;
      pair_r3  <= pair_r2;
      pick_r3  <= pick_r2;
      shift_r3 <= shift_r2;
      coef_r3  <= coef_r2;
      sb_r3    <= sb_r2;
    end
  end

  // The half is given back once its last word has been taken from the RAM
  assign release_valid = cell_dop_en && valid_r3 && tile_end_r3;
  assign release_half  = half_r3;

  // ==========================================================================
  // Read side, r4 to r8: zero fill, normalization and window
  // ==========================================================================

  logic        [         8:4] valid_r;
  hrs_dop_sb_t                sb_r     [8:4];
  logic        [BITLEN_W-1:0] shift_r4;
  logic        [W_DWCOEF-1:0] coef_r   [5:4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else if (cell_dop_en) begin
      valid_r <= {valid_r[7:4], valid_r3};
    end
  end

  always_ff @(posedge clk) begin
    if (cell_dop_en) begin
      sb_r[4]   <= sb_r3;
      shift_r4  <= shift_r3;
      coef_r[4] <= coef_r3;
      coef_r[5] <= coef_r[4];
      for (int stage = 5; stage <= 8; stage++) begin
        sb_r[stage] <= sb_r[stage-1];
      end
    end
  end

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_out_lane
    logic [ROW_BITS-1:0] row_r3;
    logic [  WORD_W-1:0] word_r4;

    assign row_r3 = bank_rdata[half_r3][pair_r3][lane];

    always_ff @(posedge clk) begin
      if (cell_dop_en) begin
        if (!read_r3) begin
          word_r4 <= '0;
        end else if (pick_r3) begin
          word_r4 <= row_r3[ROW_BITS-1:WORD_W];
        end else begin
          word_r4 <= row_r3[WORD_W-1:0];
        end
      end
    end

    for (genvar part = 0; part < 2; part++) begin : g_part
      logic signed [       W_TILE-1:0] shifted_r5;
      logic signed [    W_PART_HI-1:0] product_hi_r6;
      logic signed [    W_PART_LO-1:0] product_lo_r6;
      logic signed [       W_PROD-1:0] product_r7;
      logic signed [        W_DIN-1:0] sample_r8;
      logic signed [W_TILE-PART_W-1:0] shifted_hi;
      logic signed [         PART_W:0] shifted_lo;
      logic signed [     W_COEF_S-1:0] coef_signed;

      assign shifted_hi  = shifted_r5[W_TILE-1:PART_W];
      assign shifted_lo  = {1'b0, shifted_r5[PART_W-1:0]};
      assign coef_signed = {1'b0, coef_r[5]};

      // Normalization, then the window product in two halves and its rounding
      always_ff @(posedge clk) begin
        if (cell_dop_en) begin
          shifted_r5    <= $signed(word_r4[part*W_TILE+:W_TILE]) <<< shift_r4;
          product_hi_r6 <= shifted_hi * coef_signed;
          product_lo_r6 <= shifted_lo * coef_signed;
          product_r7    <= (W_PROD'(product_hi_r6) <<< PART_W) + W_PROD'(product_lo_r6);
          sample_r8     <= W_DIN'((product_r7 + W_PROD'(2 ** (DWIN_FRAC - 1))) >>> DWIN_FRAC);
        end
      end

      assign turn_fft_data[lane][part*W_DIN+:W_DIN] = sample_r8;
    end
  end

  assign turn_fft_valid = valid_r[8];
  assign turn_fft_sb    = sb_r[8];

endmodule
