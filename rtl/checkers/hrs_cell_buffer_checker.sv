// ----------------------------------------------------------------------------
// hrs_cell_buffer_checker.sv : cell buffer ownership, row and stream assertions
// ----------------------------------------------------------------------------

module hrs_cell_buffer_checker
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS  = 16,
    parameter int N_LANES     = 2,
    parameter int N_BANKS     = 4,
    parameter int OUT_DEPTH   = 4,
    parameter int OUT_COUNT_W = 3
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
    input logic           [              1:0]              release_half,
    input logic                                            dop_en_q,
    input logic           [              1:0][N_BANKS-1:0] cell_write_en,
    input logic           [              1:0]              power_write_en,
    input logic           [              1:0]              read_state_q,
    input logic                                            read_half_q,
    input logic                                            read_start,
    input logic                                            read_issue,
    input logic           [  OUT_COUNT_W-1:0]              out_pending_q,
    input logic                                            cell_write_valid,
    input logic           [FP_AXI_DATA_W-1:0]              cell_write_data,
    input hrs_write_tag_t                                  cell_write_tag,
    input logic                                            write_cell_ready
);

  localparam int GROUPS = N_CHANNELS / N_LANES;
  localparam logic [1:0] READ_IDLE = 2'd0;
  localparam int ORDER_DEPTH = 4;
  localparam int COUNT_W = 16;

  // ==========================================================================
  // Row halves
  // ==========================================================================

  for (genvar h = 0; h < 2; h++) begin : g_half
    half_ownership_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (cell_write_en[h] != '0 || power_write_en[h]) |->
        !(read_state_q != READ_IDLE && read_half_q == 1'(h)))
    else $error("%m: half %0d written while the read side owns it", h);
  end

  busy_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !busy_q[wr_half_q])
  else $error("%m: bin taken into busy half %0d", wr_half_q);

  dop_en_a :
  assert property (@(posedge clk) disable iff (!rst_n) !dop_en_q |-> &busy_q)
  else $error("%m: Doppler path stopped with a half free");

  release_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_half != '0 |-> (release_half & busy_q & complete_q) == release_half)
  else $error("%m: release of a half that holds no complete row");

  // ==========================================================================
  // Blocks of a row
  // ==========================================================================

  logic                       row_open_q;
  logic                       block_open_q;
  logic        [VGROUP_W-1:0] next_group_q;
  // verilator lint_off UNUSEDSIGNAL
  // The flags and the group are checked block by block
  hrs_dop_sb_t                row_sb_q;
  // verilator lint_on UNUSEDSIGNAL
  hrs_dop_sb_t                block_sb_q;
  logic        [LOG2_NDMAX:0] bin_count_q;
  hrs_dop_sb_t                sb_body;
  hrs_dop_sb_t                block_body;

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
      next_group_q <= '0;
      bin_count_q  <= '0;
    end else if (take) begin
      block_open_q <= !fft_cell_sb.last;
      bin_count_q  <= fft_cell_sb.first ? (LOG2_NDMAX + 1)'(1) : bin_count_q + 1'b1;
      if (fft_cell_sb.first) begin
        next_group_q <= fft_cell_sb.vgroup + 1'b1;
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
      take && fft_cell_sb.first && fft_cell_sb.vgroup == '0 |-> !row_open_q)
  else $error("%m: a row starts before the row before has ended");

  row_group_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && fft_cell_sb.first && fft_cell_sb.vgroup != '0 |->
      row_open_q && fft_cell_sb.vgroup == next_group_q && fft_cell_sb.copy == row_sb_q.copy &&
      fft_cell_sb.row == row_sb_q.row && fft_cell_sb.log2n == row_sb_q.log2n &&
      fft_cell_sb.exponent == row_sb_q.exponent && fft_cell_sb.job_last == row_sb_q.job_last &&
      fft_cell_sb.read_error == row_sb_q.read_error)
  else
    $error(
        "%m: block of group %0d, copy %0d, row %0d inside a row of copy %0d, row %0d",
        fft_cell_sb.vgroup,
        fft_cell_sb.copy,
        fft_cell_sb.row,
        row_sb_q.copy,
        row_sb_q.row
    );

  row_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> fft_cell_sb.row_last == (fft_cell_sb.vgroup == VGROUP_W'(GROUPS - 1)))
  else $error("%m: row_last on group %0d of %0d", fft_cell_sb.vgroup, GROUPS);

  row_size_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && fft_cell_sb.first |->
      fft_cell_sb.log2n >= ND_LOG2_W'(LOG2_NDMIN) && fft_cell_sb.log2n <= ND_LOG2_W'(LOG2_NDMAX) &&
      fft_cell_sb.log2n == job_run[fft_cell_sb.copy].log2nd)
  else
    $error(
        "%m: block of 2^%0d points in a job of LOG2ND %0d",
        fft_cell_sb.log2n,
        job_run[fft_cell_sb.copy].log2nd
    );

  // ==========================================================================
  // Complete before read
  // ==========================================================================

  // Writes into each half since its row started, counted here apart from
  // the unit's own completion flag
  logic [  COUNT_W-1:0] cell_writes_q [2];
  logic [  COUNT_W-1:0] power_writes_q[2];
  logic [ND_LOG2_W-1:0] half_log2n_q  [2];

  for (genvar h = 0; h < 2; h++) begin : g_count
    logic [2:0] bank_writes;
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
      end else if (release_half[h]) begin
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
      end
    end

    read_complete_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_start && read_half_q == 1'(h) |->
        int'(cell_writes_q[h]) == N_CHANNELS << half_log2n_q[h] &&
        int'(power_writes_q[h]) == 1 << (int'(half_log2n_q[h]) - 3))
    else
      $error(
          "%m: read of half %0d starts after %0d cell and %0d power writes, row of 2^%0d",
          h,
          cell_writes_q[h],
          power_writes_q[h],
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

  assign transfer    = cell_write_valid && write_cell_ready;
  assign cell_beats  = (N_CHANNELS / 4) << current_q.log2n;
  assign power_beats = 1 << (int'(current_q.log2n) - 3);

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

  out_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> out_pending_q < OUT_COUNT_W'(OUT_DEPTH))
  else $error("%m: read issued with %0d beats pending in a queue of %0d", out_pending_q, OUT_DEPTH);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  both_busy_c :
  cover property (@(posedge clk) disable iff (!rst_n) !dop_en_q && fft_cell_valid);

  held_beat_c :
  cover property (@(posedge clk) disable iff (!rst_n) cell_write_valid && !write_cell_ready);

endmodule

bind hrs_cell_buffer hrs_cell_buffer_checker #(
    .N_CHANNELS (N_CHANNELS),
    .N_LANES    (N_LANES),
    .N_BANKS    (N_BANKS),
    .OUT_DEPTH  (OUT_DEPTH),
    .OUT_COUNT_W(OUT_COUNT_W)
) cell_buffer_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_run         (job_run),
    .fft_cell_valid  (fft_cell_valid),
    .take            (take),
    .take_row_first  (take_row_first),
    .take_row_end    (take_row_end),
    .fft_cell_sb     (fft_cell_sb),
    .wr_half_q       (wr_half_q),
    .busy_q          (busy_q),
    .complete_q      (complete_q),
    .release_half    (release_half),
    .dop_en_q        (dop_en_q),
    .cell_write_en   (cell_port_we_q),
    .power_write_en  (power_write_en),
    .read_state_q    (read_state_q),
    .read_half_q     (read_half_q),
    .read_start      (read_start),
    .read_issue      (read_issue),
    .out_pending_q   (out_pending_q),
    .cell_write_valid(cell_write_valid),
    .cell_write_data (cell_write_data),
    .cell_write_tag  (cell_write_tag),
    .write_cell_ready(write_cell_ready)
);
