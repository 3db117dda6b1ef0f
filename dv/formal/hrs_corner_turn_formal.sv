// ----------------------------------------------------------------------------
// hrs_corner_turn_formal.sv : tile-half ownership and exactly-once proofs
// ----------------------------------------------------------------------------

module hrs_corner_turn_formal
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 2,
    parameter int N_LANES    = 2,
    parameter int TILE_WORDS = 16,
    parameter int TILE_BINS  = 4,
    parameter int CHIRPS     = 2
) (
    input logic                             clk,
    input logic                             want_claim,
    input logic                             claim_half,
    input logic                             want_beat,
    input logic                             beat_half,
    input logic        [$clog2(CHIRPS)-1:0] beat_chirp,
    input logic        [  FP_CHANNEL_W-1:0] beat_channel,
    input logic signed [       SHIFT_W-1:0] beat_shift,
    input logic                             beat_error,
    input logic        [ FP_AXI_DATA_W-1:0] beat_data,
    input logic                             want_tile,
    input logic                             tile_half,
    input logic        [   TILE_BINS_W-1:0] tile_bins,
    input logic                             tile_last,
    input logic                             cell_dop_en,
    input logic        [      W_DWCOEF-1:0] regs_turn_win_coef
);

  localparam int BANK_DEPTH = TILE_WORDS / (4 * N_LANES);
  localparam int BANK_ADDR_W = BANK_DEPTH > 1 ? $clog2(BANK_DEPTH) : 1;
  localparam int LANE_W = N_LANES > 1 ? $clog2(N_LANES) : 1;
  localparam int COUNT_W = 2;

  // ==========================================================================
  // Job: mode, T and M chosen once, N_D = 2, used chirps chosen once
  // ==========================================================================

  // Plain mode takes M of 1 or 2 and leaves T and M_s free, since it must
  // ignore them. TDM takes T of 1 or 2 and M_s of 1 or 2 with M = T M_s up
  // to CHIRPS, and DDMA takes M = N_D = 2.
  logic [             1:0] mode_code;
  logic                    slots_two;
  logic                    slot_chirps_two;
  logic [SLOT_COUNT_W-1:0] free_slots;
  logic [             1:0] free_slot_chirps;
  logic [      CHIRPS-1:0] used_chirps;

  // Flops that only hold their value start from any value and keep it, so
  // each is a free constant of the run
  always_ff @(posedge clk) begin
    mode_code        <= mode_code;
    slots_two        <= slots_two;
    slot_chirps_two  <= slot_chirps_two;
    free_slots       <= free_slots;
    free_slot_chirps <= free_slot_chirps;
    used_chirps      <= used_chirps;
  end

  logic                        rst_n;
  hrs_job_run_t                job_run     [JOB_COPIES];
  hrs_job_mode_e               mode;
  logic          [CHIRP_W-1:0] slots;
  logic          [CHIRP_W-1:0] slot_chirps;
  logic          [CHIRP_W-1:0] chirps;

  always_comb begin
    case (mode_code)
      2'd1: begin
        mode        = MODE_TDM;
        slots       = slots_two ? CHIRP_W'(2) : CHIRP_W'(1);
        slot_chirps = slot_chirps_two && slots * 2 <= CHIRPS ? CHIRP_W'(2) : CHIRP_W'(1);
        chirps      = slots * slot_chirps;
      end
      2'd2: begin
        mode        = MODE_DDMA;
        slots       = slots_two ? CHIRP_W'(2) : CHIRP_W'(1);
        slot_chirps = CHIRP_W'(2);
        chirps      = CHIRP_W'(2);
      end
      default: begin
        mode        = MODE_PLAIN;
        slots       = CHIRP_W'(free_slots);
        slot_chirps = CHIRP_W'(free_slot_chirps);
        chirps      = slot_chirps_two ? CHIRP_W'(2) : CHIRP_W'(1);
      end
    endcase
  end

  always_comb begin
    for (int copy = 0; copy < JOB_COPIES; copy++) begin
      job_run[copy]             = '0;
      job_run[copy].chirps      = CHIRP_COUNT_W'(chirps);
      job_run[copy].slot_chirps = CHIRP_COUNT_W'(slot_chirps);
      job_run[copy].mode        = mode;
      job_run[copy].slots       = SLOT_COUNT_W'(slots);
      job_run[copy].log2nd      = ND_LOG2_W'(1);
      job_run[copy].tile_bins   = TILE_BINS_W'(TILE_BINS);
      job_run[copy].rows        = ROW_COUNT_W'(TILE_BINS);
    end
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic           [        1:0]              turn_fetch_half_free;
  logic                                      fetch_turn_beat_valid;
  hrs_tile_beat_t                            fetch_turn_beat;
  logic                                      fetch_turn_tile_valid;
  hrs_tile_t                                 fetch_turn_tile;
  logic           [        9:0]              turn_regs_win_addr;
  logic                                      turn_fft_valid;
  logic           [N_LANES-1:0][2*W_DIN-1:0] turn_fft_data;
  hrs_dop_sb_t                               turn_fft_sb;
  logic                                      turn_job_lookup_copy;
  logic           [CHIRP_W-1:0]              turn_job_lookup_chirp;
  logic                                      job_turn_lookup_used;

  hrs_corner_turn #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES),
      .TILE_WORDS(TILE_WORDS),
      .TILE_BINS (TILE_BINS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_run              (job_run),
      .turn_fetch_half_free (turn_fetch_half_free),
      .fetch_turn_beat_valid(fetch_turn_beat_valid),
      .fetch_turn_beat      (fetch_turn_beat),
      .fetch_turn_beat_data (beat_data),
      .fetch_turn_tile_valid(fetch_turn_tile_valid),
      .fetch_turn_tile_half (tile_half),
      .fetch_turn_tile      (fetch_turn_tile),
      .cell_dop_en          (cell_dop_en),
      .turn_regs_win_addr   (turn_regs_win_addr),
      .regs_turn_win_coef   (regs_turn_win_coef),
      .turn_fft_valid       (turn_fft_valid),
      .turn_fft_data        (turn_fft_data),
      .turn_fft_sb          (turn_fft_sb),
      .turn_job_lookup_copy (turn_job_lookup_copy),
      .turn_job_lookup_chirp(turn_job_lookup_chirp),
      .job_turn_lookup_used (job_turn_lookup_used)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ==========================================================================
  // Chirp table, one cycle late
  // ==========================================================================

  always_ff @(posedge clk) begin
    job_turn_lookup_used <= int'(turn_job_lookup_chirp) < CHIRPS
        && used_chirps[turn_job_lookup_chirp[$clog2(CHIRPS)-1:0]];
  end

  // ==========================================================================
  // Cube fetch: claims a free half, writes every used chirp and channel of
  // one beat into it in any order, then gives the tile
  // ==========================================================================

  logic [       1:0]                                 claimed_q;
  logic [       1:0][    CHIRPS-1:0][N_CHANNELS-1:0] written_q;
  logic                                              beat_ok;
  logic                                              tile_ok;
  logic [CHIRPS-1:0][N_CHANNELS-1:0]                 needed;

  always_comb begin
    for (int chirp = 0; chirp < CHIRPS; chirp++) begin
      for (int channel = 0; channel < N_CHANNELS; channel++) begin
        needed[chirp][channel] = used_chirps[chirp] && chirp < int'(chirps);
      end
    end
  end

  assign beat_ok = want_beat && claimed_q[beat_half] && int'(beat_chirp) < int'(chirps)
      && used_chirps[beat_chirp] && int'(beat_channel) < N_CHANNELS;
  assign tile_ok = want_tile && claimed_q[tile_half] && written_q[tile_half] == needed
      && !(beat_ok && beat_half == tile_half) && tile_bins != '0
      && int'(tile_bins) <= TILE_BINS;

  always_comb begin
    fetch_turn_beat           = '0;
    fetch_turn_beat.half      = beat_half;
    fetch_turn_beat.chirp     = CHIRP_W'(beat_chirp);
    fetch_turn_beat.channel   = beat_channel;
    fetch_turn_beat.shift     = beat_shift;
    fetch_turn_beat.error     = beat_error;
    fetch_turn_tile           = '0;
    fetch_turn_tile.bin_count = tile_bins;
    fetch_turn_tile.last      = tile_last;
  end

  assign fetch_turn_beat_valid = beat_ok;
  assign fetch_turn_tile_valid = tile_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_q <= '0;
      written_q <= '0;
    end else begin
      if (want_claim && turn_fetch_half_free[claim_half] && !claimed_q[claim_half]) begin
        claimed_q[claim_half] <= 1'b1;
      end
      if (beat_ok) begin
        written_q[beat_half][beat_chirp][beat_channel] <= 1'b1;
      end
      if (tile_ok) begin
        claimed_q[tile_half] <= 1'b0;
        written_q[tile_half] <= '0;
      end
    end
  end

  // ==========================================================================
  // Tile state seen from the ports
  // ==========================================================================

  logic [1:0]                  complete_q;
  logic [1:0][TILE_BINS_W-1:0] bins_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= '0;
      bins_q     <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (tile_ok && tile_half == 1'(half)) begin
          complete_q[half] <= 1'b1;
          bins_q[half]     <= tile_bins;
        end else if (dut.release_valid && dut.release_half == 1'(half)) begin
          complete_q[half] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // One tracked word: writes since its half was freed and reads of its tile
  // ==========================================================================

  logic                   track_half;
  logic                   track_pair;
  logic                   track_pick;
  logic [     LANE_W-1:0] track_lane;
  logic [BANK_ADDR_W-1:0] track_addr;

  always_ff @(posedge clk) begin
    track_half <= track_half;
    track_pair <= track_pair;
    track_pick <= track_pick;
    track_lane <= track_lane;
    track_addr <= track_addr;
  end

  logic               track_write;
  logic               track_read;
  logic               track_written_q;
  logic [COUNT_W-1:0] track_reads_q;
  logic               track_release;
  logic               track_tile_word;

  // A row write writes both words of its pair
  assign track_write = dut.bank_write[track_half][track_pair][track_lane]
      && dut.bank_addr_q[track_half] == track_addr;
  assign track_read = dut.bank_read[track_half][track_pair][track_lane]
      && dut.bank_addr_q[track_half] == track_addr && dut.pick_r2 == track_pick;
  assign track_release = dut.release_valid && dut.release_half == track_half;
  assign track_tile_word = track_written_q
      && 2 * int'(track_pair) + int'(track_pick) < int'(bins_q[track_half]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_written_q <= 1'b0;
      track_reads_q   <= '0;
    end else if (track_release) begin
      track_written_q <= 1'b0;
      track_reads_q   <= '0;
    end else begin
      if (track_write) begin
        track_written_q <= 1'b1;
      end
      if (track_read && track_reads_q != '1) begin
        track_reads_q <= track_reads_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Ownership: the fetch writes only a half that the read side does not
  // hold, and the read side reads only a complete tile
  for (genvar half = 0; half < 2; half++) begin : g_half
    always_comb begin
      if (rst_n) begin
        write_free_half_a : assert (!(|dut.bank_write[half]) || !dut.ready_q[half]);
        read_complete_half_a :
        assert (!(|dut.bank_read[half]) || (dut.ready_q[half] && complete_q[half]));
        ready_held_a : assert (!dut.ready_q[half] || !turn_fetch_half_free[half]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      one_access_a : assert ((dut.bank_write & dut.bank_read) == '0);
      queue_room_a : assert (!dut.queue_push || !dut.u_queue.fifo_full);

      // Exactly once: never a second read, a read only of a word of the tile,
      // and the half freed only once the word of its tile has been read
      read_once_a : assert (!(track_read && track_reads_q != '0));
      read_written_a : assert (!track_read || track_tile_word);
      read_all_a :
      assert (!track_release || (track_tile_word ? track_reads_q == COUNT_W'(1)
                                                 : track_reads_q == '0));
    end
  end

  // Reachability: a tracked word of a tile read and its half freed, also in
  // a TDM job of two slots, both halves holding readable tiles, and a half
  // refilled after a release
  logic refilled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refilled_q <= 1'b0;
    end else if (track_release && track_reads_q == COUNT_W'(1)) begin
      refilled_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      word_read_freed_c : cover (track_release && track_tile_word && track_reads_q == COUNT_W'(1));
      tdm_word_read_freed_c :
      cover (mode == MODE_TDM && slots == CHIRP_W'(2) && track_release && track_tile_word
             && track_reads_q == COUNT_W'(1));
      both_ready_c : cover (dut.ready_q == 2'b11);
      refill_read_c : cover (refilled_q && track_read);
    end
  end

endmodule
