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

  function automatic int slot_limit(input hrs_job_run_t run);
    return run.mode == MODE_TDM ? int'(run.slot_chirps) : int'(run.chirps);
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

        read_in_slot_a :
        assert (!read_r2 || read_sample < slot_limit(run))
        else
          $error("%m: sample %0d read, past the slot's %0d chirps", read_sample, slot_limit(run));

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

  // Next block of the row: slot and group, and whether a row is open
  bit          row_open;
  int          row_slot;
  int          row_group;
  hrs_dop_sb_t row_sb;

  always @(posedge clk) begin
    if (!rst_n) begin
      block_count   = 0;
      last_size     = 0;
      idle_advances = 0;
      row_open      = 1'b0;
      row_slot      = 0;
      row_group     = 0;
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
          hrs_job_run_t run;
          int           slots;
          int           transmitter;
          run         = turn_fft_sb.copy == 1'b1 ? job_run_copy1 : job_run_copy0;
          slots       = slot_count(run);
          transmitter = run.mode == MODE_TDM ? int'(run.slot_tx[row_slot]) : 0;

          block_gap_a :
          assert (size >= last_size || idle_advances >= last_size - size)
          else
            $error(
                "%m: block of %0d after one of %0d with %0d idle advances",
                size,
                last_size,
                idle_advances
            );

          // Slot order, then group order, over T x C / P blocks a row
          row_order_a :
          assert (int'(turn_fft_sb.slot) == row_slot &&
                  int'(turn_fft_sb.vgroup) == transmitter * N_GROUPS + row_group)
          else
            $error(
                "%m: block of slot %0d vgroup %0d, want slot %0d vgroup %0d",
                turn_fft_sb.slot,
                turn_fft_sb.vgroup,
                row_slot,
                transmitter * N_GROUPS + row_group
            );
          row_first_a :
          assert (turn_fft_sb.row_first == !row_open)
          else $error("%m: row_first %0d on block %0d of a row", turn_fft_sb.row_first, row_group);
          row_last_a :
          assert (turn_fft_sb.row_last == (row_slot == slots - 1 && row_group == N_GROUPS - 1))
          else
            $error(
                "%m: row_last %0d on slot %0d group %0d", turn_fft_sb.row_last, row_slot, row_group
            );
          row_same_a :
          assert (!row_open || (turn_fft_sb.row == row_sb.row && turn_fft_sb.copy == row_sb.copy))
          else $error("%m: row %0d changes to %0d inside a row", row_sb.row, turn_fft_sb.row);

          if (turn_fft_sb.row_last) begin
            row_open  = 1'b0;
            row_slot  = 0;
            row_group = 0;
          end else begin
            row_open = 1'b1;
            if (row_group == N_GROUPS - 1) begin
              row_slot++;
              row_group = 0;
            end else begin
              row_group++;
            end
          end
          row_sb   = turn_fft_sb;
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
