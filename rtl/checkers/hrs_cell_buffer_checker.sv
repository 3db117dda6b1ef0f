// ----------------------------------------------------------------------------
// hrs_cell_buffer_checker.sv : cell buffer ownership, row and stream assertions
// ----------------------------------------------------------------------------

module hrs_cell_buffer_checker
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2,
    parameter int N_BANKS    = 4
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input hrs_job_run_t   [   JOB_COPIES-1:0]              job_run,
    input logic                                            fft_cell_valid,
    input logic                                            take,
    input logic                                            take_row_first,
    input logic                                            take_row_end,
    input hrs_dop_sb_t                                     fft_cell_sb,
    input logic                                            wr_half_q,
    input logic           [              1:0]              busy_q,
    input logic           [              1:0]              complete_q,
    input logic           [              1:0]              complete_set,
    input logic           [              1:0]              read_cell_release,
    input logic                                            dop_en_q,
    input logic           [              1:0][N_BANKS-1:0] cell_write_en,
    input logic           [              1:0]              power_write_en,
    input logic           [              1:0]              power_band_write,
    input logic                                            power_cell_beat_valid,
    input logic                                            power_cell_beat_half,
    input logic           [              1:0]              read_cell_bank_en,
    input logic           [              1:0]              read_cell_power_en,
    input logic                                            cell_write_valid,
    input logic           [FP_AXI_DATA_W-1:0]              cell_write_data,
    input hrs_write_tag_t                                  cell_write_tag,
    input logic                                            write_cell_ready
);

  localparam int GROUPS = N_CHANNELS / N_LANES;
  localparam int ORDER_DEPTH = 4;
  localparam int COUNT_W = 16;

  // Words and cells of a row of a job, Frame Processor Interface
  // Datasheet, section 2.2
  // verilator lint_off UNUSEDSIGNAL
  function automatic int row_slots(input hrs_job_run_t job);
    return job.mode == MODE_PLAIN ? 1 : int'(job.slots);
  endfunction

  function automatic int fft_words(input hrs_job_run_t job, input int log2n);
    return (job.mode == MODE_TDM ? int'(job.slots) : 1) * N_CHANNELS << log2n;
  endfunction

  function automatic int row_cells(input hrs_job_run_t job, input int log2n);
    return job.mode == MODE_DDMA ? 1 << (log2n - int'(job.log2b)) : 1 << log2n;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Row halves
  // ==========================================================================

  // A complete half belongs to the read side until it is released
  for (genvar h = 0; h < 2; h++) begin : g_half
    half_write_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (cell_write_en[h] != '0 || power_write_en[h]) |-> !complete_q[h])
    else $error("%m: half %0d written while it is complete", h);

    half_read_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (read_cell_bank_en[h] || read_cell_power_en[h]) |-> complete_q[h])
    else $error("%m: half %0d read before it is complete", h);

    power_source_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        power_band_write[h] |-> !(power_cell_beat_valid && power_cell_beat_half == 1'(h)))
    else $error("%m: power row of half %0d written by the band choice and the power path", h);
  end

  busy_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !busy_q[wr_half_q])
  else $error("%m: bin taken into busy half %0d", wr_half_q);

  dop_en_a :
  assert property (@(posedge clk) disable iff (!rst_n) !dop_en_q |-> &busy_q)
  else $error("%m: Doppler path stopped with a half free");

  release_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_cell_release != '0 |-> (read_cell_release & busy_q & complete_q) == read_cell_release)
  else $error("%m: release of a half that holds no complete row");

  complete_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete_set != '0 |-> (complete_set & busy_q & ~complete_q) == complete_set)
  else $error("%m: a half completes twice or without a row");

  // ==========================================================================
  // Blocks of a row
  // ==========================================================================

  // Blocks come in slot order t = 0 to T - 1 and within a slot in group
  // order g = 0 to C / P - 1, vgroup SLOT_TX[t] C / P + g in TDM and g
  // otherwise
  logic                        row_open_q;
  logic                        block_open_q;
  logic         [    TX_W-1:0] slot_q;
  logic         [VGROUP_W-1:0] group_q;
  // verilator lint_off UNUSEDSIGNAL
  // The flags and the group are checked block by block
  hrs_dop_sb_t                 row_sb_q;
  // verilator lint_on UNUSEDSIGNAL
  hrs_dop_sb_t                 block_sb_q;
  logic         [LOG2_NDMAX:0] bin_count_q;
  hrs_dop_sb_t                 sb_body;
  hrs_dop_sb_t                 block_body;
  hrs_job_run_t                sb_job;
  logic         [    TX_W-1:0] want_slot;
  logic         [VGROUP_W-1:0] want_group;
  int                          want_vgroup;
  int                          slot_count;

  assign sb_job = job_run[fft_cell_sb.copy];
  assign slot_count = sb_job.mode == MODE_TDM ? int'(sb_job.slots) : 1;
  assign want_slot = fft_cell_sb.row_first || !row_open_q ? '0 : slot_q;
  assign want_group = fft_cell_sb.row_first || !row_open_q ? '0 : group_q;
  assign want_vgroup = (sb_job.mode == MODE_TDM ? int'(sb_job.slot_tx[want_slot]) * GROUPS : 0) +
      int'(want_group);

  always_comb begin
    sb_body          = fft_cell_sb;
    sb_body.first    = 1'b0;
    sb_body.last     = 1'b0;
    block_body       = block_sb_q;
    block_body.first = 1'b0;
    block_body.last  = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open_q   <= 1'b0;
      block_open_q <= 1'b0;
      slot_q       <= '0;
      group_q      <= '0;
      bin_count_q  <= '0;
    end else if (take) begin
      block_open_q <= !fft_cell_sb.last;
      bin_count_q  <= fft_cell_sb.first ? (LOG2_NDMAX + 1)'(1) : bin_count_q + 1'b1;
      if (fft_cell_sb.first) begin
        if (int'(want_group) == GROUPS - 1) begin
          group_q <= '0;
          slot_q  <= want_slot + 1'b1;
        end else begin
          group_q <= want_group + 1'b1;
          slot_q  <= want_slot;
        end
      end
      if (take_row_first) begin
        row_open_q <= 1'b1;
      end else if (take_row_end) begin
        row_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_row_first) begin
      row_sb_q <= fft_cell_sb;
    end
    if (take && fft_cell_sb.first) begin
      block_sb_q <= fft_cell_sb;
    end
  end

  block_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> fft_cell_sb.first == !block_open_q)
  else $error("%m: first flag out of place");

  block_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> fft_cell_sb.last ==
      ((fft_cell_sb.first ? 1 : int'(bin_count_q) + 1) == (1 << fft_cell_sb.log2n)))
  else $error("%m: last flag not on bin N_D - 1");

  block_sideband_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !fft_cell_sb.first |-> sb_body == block_body)
  else $error("%m: sideband changed inside a block");

  row_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && fft_cell_sb.first |-> fft_cell_sb.row_first == !row_open_q)
  else $error("%m: row_first %0d with a row open %0d", fft_cell_sb.row_first, row_open_q);

  block_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && fft_cell_sb.first |->
      fft_cell_sb.slot == want_slot && int'(fft_cell_sb.vgroup) == want_vgroup)
  else
    $error(
        "%m: block of slot %0d vgroup %0d, expected slot %0d vgroup %0d",
        fft_cell_sb.slot,
        fft_cell_sb.vgroup,
        want_slot,
        want_vgroup
    );

  row_block_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && fft_cell_sb.first && !fft_cell_sb.row_first |->
      fft_cell_sb.copy == row_sb_q.copy && fft_cell_sb.row == row_sb_q.row &&
      fft_cell_sb.log2n == row_sb_q.log2n && fft_cell_sb.exponent == row_sb_q.exponent &&
      fft_cell_sb.job_last == row_sb_q.job_last && fft_cell_sb.read_error == row_sb_q.read_error)
  else
    $error(
        "%m: block of copy %0d, row %0d inside a row of copy %0d, row %0d",
        fft_cell_sb.copy,
        fft_cell_sb.row,
        row_sb_q.copy,
        row_sb_q.row
    );

  row_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && fft_cell_sb.first |-> fft_cell_sb.row_last ==
      (int'(want_slot) == slot_count - 1 && int'(want_group) == GROUPS - 1))
  else $error("%m: row_last on slot %0d group %0d", want_slot, want_group);

  row_size_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && fft_cell_sb.first |->
      fft_cell_sb.log2n >= ND_LOG2_W'(LOG2_NDMIN) && fft_cell_sb.log2n <= ND_LOG2_W'(LOG2_NDMAX) &&
      fft_cell_sb.log2n == sb_job.log2nd && fft_words(
      sb_job, int'(fft_cell_sb.log2n)
  ) <= N_CHANNELS * 512)
  else $error("%m: block of 2^%0d points in a job of LOG2ND %0d", fft_cell_sb.log2n, sb_job.log2nd);

  // ==========================================================================
  // Complete rows
  // ==========================================================================

  // Writes into each half since its row started, counted here apart from
  // the unit's own completion flag
  logic [  COUNT_W-1:0] cell_writes_q [2];
  logic [  COUNT_W-1:0] power_writes_q[2];
  logic [ND_LOG2_W-1:0] half_log2n_q  [2];
  logic [   COPY_W-1:0] half_copy_q   [2];

  for (genvar h = 0; h < 2; h++) begin : g_count
    logic [2:0] bank_writes;
    int         want_power;
    always_comb begin
      bank_writes = '0;
      for (int b = 0; b < N_BANKS; b++) begin
        bank_writes = bank_writes + 3'(cell_write_en[h][b]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cell_writes_q[h]  <= '0;
        power_writes_q[h] <= '0;
      end else if (read_cell_release[h]) begin
        cell_writes_q[h]  <= '0;
        power_writes_q[h] <= '0;
      end else begin
        cell_writes_q[h]  <= cell_writes_q[h] + COUNT_W'(bank_writes);
        power_writes_q[h] <= power_writes_q[h] + COUNT_W'(power_write_en[h]);
      end
    end

    always_ff @(posedge clk) begin
      if (take_row_first && wr_half_q == 1'(h)) begin
        half_log2n_q[h] <= fft_cell_sb.log2n;
        half_copy_q[h]  <= fft_cell_sb.copy;
      end
    end

    // Every cell write of the row is in the RAM before its power row ends
    assign want_power = (row_cells(job_run[half_copy_q[h]], int'(half_log2n_q[h])) + 7) / 8;

    complete_count_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        complete_set[h] |->
        int'(cell_writes_q[h]) == fft_words(
        job_run[half_copy_q[h]], int'(half_log2n_q[h])
    ) && int'(power_writes_q[h]) + 1 == want_power)
    else
      $error(
          "%m: half %0d complete after %0d cell and %0d power writes, row of 2^%0d",
          h,
          cell_writes_q[h],
          power_writes_q[h] + 1,
          half_log2n_q[h]
      );
  end

  // ==========================================================================
  // Row order and beat sequence
  // ==========================================================================

  typedef struct packed {
    logic [COPY_W-1:0]    copy;
    logic [ROW_W-1:0]     row;
    logic [ND_LOG2_W-1:0] log2n;
    logic                 job_last;
  } row_entry_t;

  row_entry_t               order_q       [ORDER_DEPTH];
  logic       [        2:0] order_count_q;
  row_entry_t               current_q;
  logic       [        1:0] expect_kind_q;
  logic       [COUNT_W-1:0] beat_q;
  logic                     transfer;
  int                       cell_beats;
  int                       power_beats;
  int                       current_cells;

  // A row holds N_c cells of V / 4 beats and ceil(N_c / 8) power beats
  assign transfer = cell_write_valid && write_cell_ready;
  assign current_cells = row_cells(job_run[current_q.copy], int'(current_q.log2n));
  assign cell_beats = current_cells * row_slots(job_run[current_q.copy]) * N_CHANNELS / 4;
  assign power_beats = (current_cells + 7) / 8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
      expect_kind_q <= 2'(WRITE_HEADER);
      beat_q        <= '0;
    end else begin
      if (take_row_end && !(transfer && cell_write_tag.kind == WRITE_HEADER)) begin
        order_count_q <= order_count_q + 1'b1;
      end else if (!take_row_end && transfer && cell_write_tag.kind == WRITE_HEADER) begin
        order_count_q <= order_count_q - 1'b1;
      end
      if (transfer) begin
        case (cell_write_tag.kind)
          WRITE_HEADER: begin
            expect_kind_q <= 2'(WRITE_CELLS);
            beat_q        <= '0;
          end
          WRITE_CELLS: begin
            expect_kind_q <= cell_write_tag.region_last ? 2'(WRITE_POWER) : 2'(WRITE_CELLS);
            beat_q        <= cell_write_tag.region_last ? '0 : beat_q + 1'b1;
          end
          default: begin
            expect_kind_q <= cell_write_tag.region_last ? 2'(WRITE_HEADER) : 2'(WRITE_POWER);
            beat_q        <= cell_write_tag.region_last ? '0 : beat_q + 1'b1;
          end
        endcase
      end
    end
  end

  // Rows in the order their last bins were taken
  always_ff @(posedge clk) begin
    logic [2:0] count;
    count = order_count_q;
    if (transfer && cell_write_tag.kind == WRITE_HEADER) begin
      current_q <= order_q[0];
      for (int i = 0; i < ORDER_DEPTH - 1; i++) begin
        order_q[i] <= order_q[i+1];
      end
      count = count - 1'b1;
    end
    if (take_row_end) begin
      order_q[2'(count)] <= '{
          copy: fft_cell_sb.copy,
          row: fft_cell_sb.row,
          log2n: fft_cell_sb.log2n,
          job_last: fft_cell_sb.job_last
      };
    end
  end

  order_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= 3'd2)
  else $error("%m: %0d rows complete and waiting, two halves", order_count_q);

  header_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer && cell_write_tag.kind == WRITE_HEADER |->
      order_count_q != '0 && cell_write_tag.copy == order_q[0].copy &&
      cell_write_tag.row == order_q[0].row)
  else
    $error(
        "%m: header of copy %0d row %0d, oldest complete row is copy %0d row %0d",
        cell_write_tag.copy,
        cell_write_tag.row,
        order_q[0].copy,
        order_q[0].row
    );

  beat_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer |-> 2'(cell_write_tag.kind) == expect_kind_q)
  else $error("%m: beat of kind %0d, expected %0d", cell_write_tag.kind, expect_kind_q);

  beat_row_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer && cell_write_tag.kind != WRITE_HEADER |->
      cell_write_tag.copy == current_q.copy && cell_write_tag.row == current_q.row)
  else
    $error(
        "%m: beat of copy %0d row %0d inside row %0d",
        cell_write_tag.copy,
        cell_write_tag.row,
        current_q.row
    );

  beat_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer && cell_write_tag.kind != WRITE_HEADER |->
      cell_write_tag.region_last == (int'(beat_q) + 1 ==
      (cell_write_tag.kind == WRITE_CELLS ? cell_beats : power_beats)))
  else $error("%m: region_last %0d on beat %0d", cell_write_tag.region_last, beat_q);

  beat_job_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer |-> cell_write_tag.job_last ==
      (cell_write_tag.kind == WRITE_POWER && cell_write_tag.region_last && current_q.job_last))
  else $error("%m: job_last out of place");

  // ==========================================================================
  // Output stream
  // ==========================================================================

  stream_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_write_valid && !write_cell_ready |=>
      cell_write_valid && $stable(
      cell_write_data
  ) && $stable(
      cell_write_tag
  ))
  else $error("%m: beat changed or withdrawn while held");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  both_busy_c :
  cover property (@(posedge clk) disable iff (!rst_n) !dop_en_q && fft_cell_valid);

  held_beat_c :
  cover property (@(posedge clk) disable iff (!rst_n) cell_write_valid && !write_cell_ready);

  tdm_row_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_row_end && sb_job.mode == MODE_TDM && sb_job.slot_tx[0] != '0);

  ddma_row_c :
  cover property (@(posedge clk) disable iff (!rst_n) take_row_end && sb_job.mode == MODE_DDMA);

  tdm_one_slot_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_row_end && sb_job.mode == MODE_TDM && sb_job.slots == SLOT_COUNT_W'(1));

  tdm_twelve_slots_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_row_end && sb_job.mode == MODE_TDM && sb_job.slots == SLOT_COUNT_W'(MAX_SLOTS));

  // Mode of the row each half holds
  logic [1:0][1:0] half_mode_q;

  always_ff @(posedge clk) begin
    if (take_row_first) begin
      half_mode_q[wr_half_q] <= sb_job.mode;
    end
  end

  // A row of another mode starts while the other half still holds its row
  mode_change_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_row_first && busy_q[!wr_half_q] && half_mode_q[!wr_half_q] != 2'(sb_job.mode));

endmodule

bind hrs_cell_buffer hrs_cell_buffer_checker #(
    .N_CHANNELS(N_CHANNELS),
    .N_LANES   (N_LANES),
    .N_BANKS   (N_BANKS)
) cell_buffer_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .job_run              (job_run),
    .fft_cell_valid       (fft_cell_valid),
    .take                 (take),
    .take_row_first       (take_row_first),
    .take_row_end         (take_row_end),
    .fft_cell_sb          (fft_cell_sb),
    .wr_half_q            (wr_half_q),
    .busy_q               (busy_q),
    .complete_q           (complete_q),
    .complete_set         (complete_set),
    .read_cell_release    (read_cell_release),
    .dop_en_q             (dop_en_q),
    .cell_write_en        (cell_port_we_q),
    .power_write_en       (power_write_en),
    .power_band_write     (power_band_write),
    .power_cell_beat_valid(power_cell_beat_valid),
    .power_cell_beat_half (power_cell_beat.half),
    .read_cell_bank_en    (read_cell_bank_en),
    .read_cell_power_en   (read_cell_power_en),
    .cell_write_valid     (cell_write_valid),
    .cell_write_data      (cell_write_data),
    .cell_write_tag       (cell_write_tag),
    .write_cell_ready     (write_cell_ready)
);
