// ----------------------------------------------------------------------------
// hrs_corner_turn_checker.sv : tile-half ownership and exactly-once reading
// ----------------------------------------------------------------------------

module hrs_corner_turn_checker
  import hrs_frame_pkg::*;
#(
    parameter int N_LANES     = 2,
    parameter int N_GROUPS    = 8,
    parameter int BANK_DEPTH  = 4096,
    parameter int BANK_ADDR_W = 12,
    parameter int OFFSET_W    = 18
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input hrs_job_run_t                                                   job_run_copy0,
    input hrs_job_run_t                                                   job_run_copy1,
    input logic                                                           cell_dop_en,
    input logic           [            1:0]                               turn_fetch_half_free,
    input logic                                                           fetch_turn_beat_valid,
    // Only the place of a beat and of a tile are checked
    // verilator lint_off UNUSEDSIGNAL
    input hrs_tile_beat_t                                                 fetch_turn_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                                           fetch_turn_tile_valid,
    input logic                                                           fetch_turn_tile_half,
    input logic                                                           turn_fft_valid,
    input hrs_dop_sb_t                                                    turn_fft_sb,
    input logic           [            1:0]                               ready_q,
    input logic           [            1:0][            1:0][N_LANES-1:0] bank_write,
    input logic           [            1:0][            1:0][N_LANES-1:0] bank_read,
    input logic           [            1:0][BANK_ADDR_W-1:0]              bank_addr_q,
    input logic           [TILE_BEAT_W-1:0]                               beat_w3,
    input logic                                                           pick_r2,
    input logic                                                           valid_r2,
    input logic                                                           read_r2,
    // verilator lint_off UNUSEDSIGNAL
    input hrs_dop_sb_t                                                    sb_r2,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                                           beat_valid_w2,
    input logic           [   OFFSET_W-1:0]                               offset_w2,
    input logic           [   OFFSET_W-1:0]                               low_w2,
    input logic                                                           queue_push,
    input logic                                                           queue_full,
    input logic                                                           push_half,
    // verilator lint_off UNUSEDSIGNAL
    input hrs_tile_t                                                      push_tile,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                                           release_valid,
    input logic                                                           release_half
);

  localparam int WORDS = 8 * N_LANES * BANK_DEPTH;

  // ==========================================================================
  // Ownership
  // ==========================================================================

  beat_free_half_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_turn_beat_valid |-> turn_fetch_half_free[fetch_turn_beat.half])
  else $error("%m: beat into half %0d, which is not free", fetch_turn_beat.half);

  tile_free_half_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_turn_tile_valid |-> turn_fetch_half_free[fetch_turn_tile_half])
  else $error("%m: tile given for half %0d, which is not free", fetch_turn_tile_half);

  for (genvar half = 0; half < 2; half++) begin : g_half
    write_free_half_a :
    assert property (@(posedge clk) disable iff (!rst_n) |bank_write[half] |-> !ready_q[half])
    else $error("%m: write into half %0d while the read side holds it", half);

    read_complete_half_a :
    assert property (@(posedge clk) disable iff (!rst_n) |bank_read[half] |-> ready_q[half])
    else $error("%m: read of half %0d before its tile is complete", half);

    ready_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ready_q[half] |-> !turn_fetch_half_free[half])
    else $error("%m: half %0d readable and free at once", half);
  end

  one_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_write & bank_read) == '0)
  else $error("%m: read and write meet on one bank");

  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("%m: tile queue overflows");

  write_in_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_w2 |-> offset_w2 + low_w2 < OFFSET_W'(BANK_DEPTH))
  else $error("%m: write address %0d beyond the bank", offset_w2 + low_w2);

  // ==========================================================================
  // Exactly once: one written and one read bit per word, and its place
  // ==========================================================================

  // The scoreboard and the block count below update and check their state in
  // one pass each clock, as a testbench does, and use only the low bits of
  // the indices and sidebands they keep
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  bit                      written       [WORDS];
  bit                      taken         [WORDS];
  logic [ TILE_BINS_W-1:0] word_bin      [WORDS];
  logic [     CHIRP_W-1:0] word_chirp    [WORDS];
  logic [FP_CHANNEL_W-1:0] word_channel  [WORDS];
  logic [ TILE_BINS_W-1:0] tile_bins_seen[    2];
  logic [       ROW_W-1:0] tile_row_seen [    2];

  // The write pipeline's beat, three cycles after the port
  bit                      beat_valid_d  [  3:1];
  logic [     CHIRP_W-1:0] beat_chirp_d  [  3:1];
  logic [FP_CHANNEL_W-1:0] beat_channel_d[  3:1];

  // Sample index of the block at r2
  int                      read_sample;

  function automatic int word_index(input int half, input int pair, input int lane, input int addr,
                                    input int pick);
    return (((half * 2 + pair) * N_LANES + lane) * BANK_DEPTH + addr) * 2 + pick;
  endfunction

  function automatic int slot_count(input hrs_job_run_t run);
    return run.mode == MODE_TDM ? int'(run.slots) : 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      written      = '{default: 1'b0};
      taken        = '{default: 1'b0};
      beat_valid_d = '{default: 1'b0};
      read_sample  = 0;
    end else begin
      if (cell_dop_en && valid_r2) begin
        hrs_job_run_t run;
        int           chirp;
        int           group;
        run         = sb_r2.copy == 1'b1 ? job_run_copy1 : job_run_copy0;
        read_sample = sb_r2.first ? 0 : read_sample + 1;
        chirp       = read_sample * slot_count(run) + int'(sb_r2.slot);
        group       = int'(sb_r2.vgroup) % N_GROUPS;

        for (int half = 0; half < 2; half++) begin
          for (int pair = 0; pair < 2; pair++) begin
            for (int lane = 0; lane < N_LANES; lane++) begin
              if (bank_read[half][pair][lane]) begin
                int index;
                int bin;
                index = word_index(half, pair, lane, int'(bank_addr_q[half]), int'(pick_r2));
                bin   = int'(TILE_BINS_W'(sb_r2.row - tile_row_seen[half]));
                read_written_a :
                assert (written[index])
                else $error("%m: word %0d of half %0d read but never written", index, half);
                read_once_a :
                assert (!taken[index])
                else $error("%m: word %0d of half %0d read twice", index, half);
                read_place_a :
                assert (int'(word_bin[index]) == bin && int'(word_chirp[index]) == chirp &&
                        int'(word_channel[index]) == group * N_LANES + lane)
                else
                  $error(
                      "%m: read of bin %0d chirp %0d channel %0d, want %0d, %0d, %0d",
                      word_bin[index],
                      word_chirp[index],
                      word_channel[index],
                      bin,
                      chirp,
                      group * N_LANES + lane
                  );
                taken[index] = 1'b1;
              end
            end
          end
        end
      end
      for (int half = 0; half < 2; half++) begin
        for (int pair = 0; pair < 2; pair++) begin
          for (int lane = 0; lane < N_LANES; lane++) begin
            if (bank_write[half][pair][lane]) begin
              for (int pick = 0; pick < 2; pick++) begin
                int index;
                index               = word_index(half, pair, lane, int'(bank_addr_q[half]), pick);
                written[index]      = 1'b1;
                word_bin[index]     = TILE_BINS_W'(4 * int'(beat_w3) + 2 * pair + pick);
                word_chirp[index]   = beat_chirp_d[3];
                word_channel[index] = beat_channel_d[3];
              end
            end
          end
        end
      end
      if (queue_push) begin
        tile_bins_seen[push_half] = push_tile.bin_count;
        tile_row_seen[push_half]  = push_tile.row_first;
      end
      if (release_valid) begin
        int missed;
        missed = 0;
        for (int index = 0; index < WORDS; index++) begin
          if (index / (WORDS / 2) == int'(release_half)) begin
            if (written[index] && word_bin[index] < tile_bins_seen[release_half] && !taken[index]) begin
              missed++;
            end
            written[index] = 1'b0;
            taken[index]   = 1'b0;
          end
        end
        read_all_a :
        assert (missed == 0)
        else $error("%m: half %0d freed with %0d words of its tile unread", release_half, missed);
      end
      for (int stage = 3; stage > 1; stage--) begin
        beat_valid_d[stage]   = beat_valid_d[stage-1];
        beat_chirp_d[stage]   = beat_chirp_d[stage-1];
        beat_channel_d[stage] = beat_channel_d[stage-1];
      end
      beat_valid_d[1]   = fetch_turn_beat_valid;
      beat_chirp_d[1]   = fetch_turn_beat.chirp;
      beat_channel_d[1] = fetch_turn_beat.channel;
    end
  end

  // ==========================================================================
  // Blocks at the output
  // ==========================================================================

  int          block_count;
  int          last_size;
  int          idle_advances;
  hrs_dop_sb_t block_sb;

  always @(posedge clk) begin
    if (!rst_n) begin
      block_count   = 0;
      last_size     = 0;
      idle_advances = 0;
    end else if (cell_dop_en) begin
      if (turn_fft_valid) begin
        int size;
        size = 1 << turn_fft_sb.log2n;
        block_first_a :
        assert (turn_fft_sb.first == (block_count == 0))
        else $error("%m: first flag at sample %0d of a block", block_count);
        block_last_a :
        assert (turn_fft_sb.last == (block_count == size - 1))
        else $error("%m: last flag at sample %0d of a block of %0d", block_count, size);
        if (block_count == 0) begin
          block_gap_a :
          assert (size >= last_size || idle_advances >= last_size - size)
          else
            $error(
                "%m: block of %0d after one of %0d with %0d idle advances",
                size,
                last_size,
                idle_advances
            );
          block_sb = turn_fft_sb;
        end else begin
          block_sideband_a :
          assert (turn_fft_sb.copy == block_sb.copy && turn_fft_sb.row == block_sb.row &&
                  turn_fft_sb.vgroup == block_sb.vgroup && turn_fft_sb.slot == block_sb.slot &&
                  turn_fft_sb.log2n == block_sb.log2n &&
                  turn_fft_sb.exponent == block_sb.exponent &&
                  turn_fft_sb.read_error == block_sb.read_error &&
                  turn_fft_sb.row_first == block_sb.row_first &&
                  turn_fft_sb.row_last == block_sb.row_last &&
                  turn_fft_sb.job_last == block_sb.job_last)
          else $error("%m: sideband changes inside a block");
        end
        block_count   = turn_fft_sb.last ? 0 : block_count + 1;
        last_size     = size;
        idle_advances = 0;
      end else begin
        if (block_count == 0) begin
          idle_advances++;
        end
        block_valid_a :
        assert (block_count == 0)
        else $error("%m: gap inside a block at sample %0d", block_count);
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

  // ==========================================================================
  // Rows, slots and reads below M_s
  // ==========================================================================

  // Only the mode, T, M, M_s and slot table of a job are checked
  /* verilator lint_off UNUSEDSIGNAL */
  hrs_job_run_t                    block_run;
  hrs_job_run_t                    read_run;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            block_start;
  logic         [SLOT_COUNT_W-1:0] block_slots;
  logic         [    VGROUP_W-1:0] block_vgroup;
  logic         [ CHIRP_COUNT_W:0] read_limit;

  // Next block of the row, and whether a row is open
  logic                            row_open_q;
  logic         [SLOT_COUNT_W-1:0] row_slot_q;
  logic         [    VGROUP_W-1:0] row_group_q;
  logic         [       ROW_W-1:0] row_q;
  logic         [      COPY_W-1:0] row_copy_q;

  // Sample index of the next read at r2
  logic         [ CHIRP_COUNT_W:0] read_sample_q;

  assign block_run = turn_fft_sb.copy == 1'b1 ? job_run_copy1 : job_run_copy0;
  assign read_run = sb_r2.copy == 1'b1 ? job_run_copy1 : job_run_copy0;
  assign block_start = cell_dop_en && turn_fft_valid && turn_fft_sb.first;
  assign block_slots = block_run.mode == MODE_TDM ? block_run.slots : SLOT_COUNT_W'(1);
  assign block_vgroup = block_run.mode == MODE_TDM && int'(row_slot_q) < MAX_SLOTS
      ? VGROUP_W'(block_run.slot_tx[row_slot_q]) * VGROUP_W'(N_GROUPS) + row_group_q
      : row_group_q;
  assign read_limit = {1'b0, read_run.mode == MODE_TDM ? read_run.slot_chirps : read_run.chirps};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open_q  <= 1'b0;
      row_slot_q  <= '0;
      row_group_q <= '0;
      row_q       <= '0;
      row_copy_q  <= '0;
    end else if (block_start) begin
      row_q      <= turn_fft_sb.row;
      row_copy_q <= turn_fft_sb.copy;
      if (turn_fft_sb.row_last) begin
        row_open_q  <= 1'b0;
        row_slot_q  <= '0;
        row_group_q <= '0;
      end else if (row_group_q == VGROUP_W'(N_GROUPS - 1)) begin
        row_open_q  <= 1'b1;
        row_slot_q  <= row_slot_q + 1'b1;
        row_group_q <= '0;
      end else begin
        row_open_q  <= 1'b1;
        row_group_q <= row_group_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_sample_q <= '0;
    end else if (cell_dop_en && valid_r2) begin
      read_sample_q <= sb_r2.last ? '0 : read_sample_q + 1'b1;
    end
  end

  // Slot order, then group order, over T x C / P blocks a row. The action
  // blocks run after the edge, so they print sampled values.
  row_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_start |-> TX_W'(turn_fft_sb.slot) == TX_W'(row_slot_q)
      && turn_fft_sb.vgroup == block_vgroup)
  else $error("%m: block out of order, want slot %0d", $sampled(row_slot_q));

  row_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_start |-> turn_fft_sb.row_first == !row_open_q)
  else $error("%m: row_first wrong on group %0d", $sampled(row_group_q));

  row_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_start |-> turn_fft_sb.row_last
      == (row_slot_q == block_slots - 1'b1 && row_group_q == VGROUP_W'(N_GROUPS - 1)))
  else $error("%m: row_last wrong on slot %0d", $sampled(row_slot_q));

  row_same_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_start && row_open_q |-> turn_fft_sb.row == row_q && turn_fft_sb.copy == row_copy_q)
  else $error("%m: row changes inside row %0d", $sampled(row_q));

  read_in_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_dop_en && valid_r2 && read_r2 |-> read_sample_q < read_limit)
  else $error("%m: sample %0d read, past M_s", $sampled(read_sample_q));

  // A TDM slot padded with zeros past its M_s chirps
  tdm_padded_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      cell_dop_en && valid_r2 && read_run.mode == MODE_TDM && read_sample_q >= read_limit);

endmodule

bind hrs_corner_turn hrs_corner_turn_checker #(
    .N_LANES    (N_LANES),
    .N_GROUPS   (N_GROUPS),
    .BANK_DEPTH (BANK_DEPTH),
    .BANK_ADDR_W(BANK_ADDR_W),
    .OFFSET_W   (OFFSET_W)
) corner_turn_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .job_run_copy0        (job_run[0]),
    .job_run_copy1        (job_run[1]),
    .cell_dop_en          (cell_dop_en),
    .turn_fetch_half_free (turn_fetch_half_free),
    .fetch_turn_beat_valid(fetch_turn_beat_valid),
    .fetch_turn_beat      (fetch_turn_beat),
    .fetch_turn_tile_valid(fetch_turn_tile_valid),
    .fetch_turn_tile_half (fetch_turn_tile_half),
    .turn_fft_valid       (turn_fft_valid),
    .turn_fft_sb          (turn_fft_sb),
    .ready_q              (ready_q),
    .bank_write           (bank_write),
    .bank_read            (bank_read),
    .bank_addr_q          (bank_addr_q),
    .beat_w3              (beat_w3),
    .pick_r2              (pick_r2),
    .valid_r2             (valid_r2),
    .read_r2              (read_r2),
    .sb_r2                (sb_r2),
    .beat_valid_w2        (beat_valid_w2),
    .offset_w2            (offset_w2),
    .low_w2               (low_w2),
    .queue_push           (queue_push),
    .queue_full           (queue_full),
    .push_half            (tile_half_w[4]),
    .push_tile            (tile_w[4]),
    .release_valid        (release_valid),
    .release_half         (release_half)
);
