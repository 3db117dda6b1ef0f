// ----------------------------------------------------------------------------
// hrs_cell_band.sv : DDMA band choice and power row of a finished half
// ----------------------------------------------------------------------------

module hrs_cell_band
  import hrs_frame_pkg::*;
  import hrs_cell_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  hrs_job_run_t   [  JOB_COPIES-1:0] job_run,
    input  hrs_cell_row_t  [ CELL_HALVES-1:0] cell_band_row,
    input  logic                              power_band_row_end,
    input  logic                              power_band_row_half,
    output logic                              band_power_acc_read,
    output logic                              band_power_acc_half,
    output logic           [CELL_INDEX_W-1:0] band_power_acc_addr,
    input  logic           [ W_POWER_SUM-1:0] power_band_acc_rdata,
    output logic                              band_cell_beat_valid,
    output hrs_cell_beat_t                    band_cell_beat
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Taps reach E - 1 <= 14 and T - 1 <= 11. The line is a power of two
  // long, so no tap index can pass its end.
  localparam int DELAY_DEPTH = MAX_BANDS;
  localparam int BAND_INDEX_W = LOG2B_MAX;
  localparam int COUNT_W = LOG2B_MAX + 1;  // prefix count k, 1 to B
  localparam int LOG2W_W = $clog2(LOG2_NDMAX - LOG2B_MIN + 1);
  localparam int TAP_W = $clog2(DELAY_DEPTH);

  typedef logic [W_POWER_SUM-1:0] sum_t;

  // One bin power of a cell, k = b + 1 after it is added. The run of E
  // bands that ends at band b starts at s = k - E. The codes of a start
  // s >= T + 1 wrap, so their own span (bands s - T to s - 1) is kept
  // instead and the run is the total less it.
  typedef struct packed {
    logic                    first;       // k = 1
    logic                    last;        // k = B
    logic                    run;         // k >= E
    logic                    run_first;   // k = E, so A(k - E) = 0
    logic [BAND_INDEX_W-1:0] run_start;   // s = k - E
    logic                    code;        // T + 1 <= k <= B - 1
    logic                    code_first;  // k = T + 1
    logic [BAND_INDEX_W-1:0] code_start;  // s = k
    logic [BAND_CELL_W-1:0]  index;
    logic                    row_end;
  } band_tag_t;

  // ==========================================================================
  // Row start and parameters
  // ==========================================================================

  logic                             busy_q;
  logic                             issue_q;
  logic          [ CELL_HALVES-1:0] pending_q;
  logic                             half_q;
  logic          [     LOG2W_W-1:0] log2w_q;
  logic          [BAND_INDEX_W-1:0] band_last_q;
  logic          [ BAND_CELL_W-1:0] cell_last_q;
  logic          [BAND_INDEX_W-1:0] runs_q;
  logic          [BAND_INDEX_W-1:0] slots_q;
  logic          [BAND_INDEX_W-1:0] band_q;
  logic          [ BAND_CELL_W-1:0] cell_q;
  logic                             start;
  logic                             start_half;
  logic                             row_done;
  // verilator lint_off UNUSEDSIGNAL
  // Only the copy and size of the row and the band fields of the job are read
  hrs_cell_row_t                    start_row;
  hrs_job_run_t                     start_job;
  // verilator lint_on UNUSEDSIGNAL

  // A row waits while the unit is busy with the other half. The unit stays
  // busy until the row's last power beat, so the parameters below hold for
  // every stage of the row.
  assign start      = !busy_q && pending_q != '0;
  assign start_half = !pending_q[0];
  assign start_row  = cell_band_row[start_half];
  assign start_job  = job_run[start_row.copy];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      busy_q    <= 1'b0;
      issue_q   <= 1'b0;
      half_q    <= 1'b0;
      band_q    <= '0;
      cell_q    <= '0;
    end else begin
      for (int h = 0; h < CELL_HALVES; h++) begin
        pending_q[h] <= (pending_q[h] || (power_band_row_end && power_band_row_half == 1'(h))) &&
            !(start && start_half == 1'(h));
      end
      if (start) begin
        busy_q  <= 1'b1;
        issue_q <= 1'b1;
        half_q  <= start_half;
        band_q  <= '0;
        cell_q  <= '0;
      end else begin
        if (row_done) begin
          busy_q <= 1'b0;
        end
        if (issue_q) begin
          band_q <= band_q == band_last_q ? '0 : band_q + 1'b1;
          if (band_q == band_last_q) begin
            cell_q <= cell_q + 1'b1;
            if (cell_q == cell_last_q) begin
              issue_q <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      log2w_q     <= LOG2W_W'(start_row.log2n - ND_LOG2_W'(start_job.log2b));
      band_last_q <= BAND_INDEX_W'((1 << start_job.log2b) - 1);
      cell_last_q <= BAND_CELL_W'((1 << (start_row.log2n - ND_LOG2_W'(start_job.log2b))) - 1);
      runs_q      <= BAND_INDEX_W'((1 << start_job.log2b) - int'(start_job.slots));
      slots_q     <= BAND_INDEX_W'(start_job.slots);
    end
  end

  // ==========================================================================
  // i1 to i3: bin power reads, B a cell
  // ==========================================================================

  // Cell d reads bins d + bW for b = 0 to B - 1
  logic      [COUNT_W-1:0] count;
  band_tag_t               issue_tag;
  logic                    valid_i1;
  band_tag_t               tag_i1;
  logic                    valid_i2;
  band_tag_t               tag_i2;
  logic                    valid_i3;
  band_tag_t               tag_i3;
  sum_t                    bin_power_i3;

  assign count = COUNT_W'(band_q) + 1'b1;

  always_comb begin
    issue_tag            = '0;
    issue_tag.first      = band_q == '0;
    issue_tag.last       = band_q == band_last_q;
    issue_tag.run        = count >= COUNT_W'(runs_q);
    issue_tag.run_first  = count == COUNT_W'(runs_q);
    issue_tag.run_start  = BAND_INDEX_W'(count - COUNT_W'(runs_q));
    issue_tag.code       = count > COUNT_W'(slots_q) && band_q != band_last_q;
    issue_tag.code_first = count == COUNT_W'(slots_q) + 1'b1;
    issue_tag.code_start = BAND_INDEX_W'(count);
    issue_tag.index      = cell_q;
    issue_tag.row_end    = band_q == band_last_q && cell_q == cell_last_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_i1 <= 1'b0;
      valid_i2 <= 1'b0;
      valid_i3 <= 1'b0;
    end else begin
      valid_i1 <= issue_q;
      valid_i2 <= valid_i1;
      valid_i3 <= valid_i2;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      tag_i1 <= issue_tag;
      band_power_acc_addr <= CELL_INDEX_W'((CELL_INDEX_W'(band_q) << log2w_q) | CELL_INDEX_W'(cell_q));
    end
    if (valid_i1) begin
      tag_i2 <= tag_i1;
    end
    if (valid_i2) begin
      tag_i3       <= tag_i2;
      bin_power_i3 <= power_band_acc_rdata;
    end
  end

  assign band_power_acc_read = valid_i1;
  assign band_power_acc_half = half_q;

  // ==========================================================================
  // p1, p2: prefix sum A(k) of the cell, low half first
  // ==========================================================================

  logic                        valid_p1;
  band_tag_t                   tag_p1;
  logic      [  SUM_SPLIT-1:0] prefix_low_q;
  logic                        carry_p1;
  logic      [ SUM_HIGH_W-1:0] high_p1;
  logic                        valid_p2;
  band_tag_t                   tag_p2;
  logic      [ SUM_HIGH_W-1:0] prefix_high_q;
  logic      [  SUM_SPLIT-1:0] low_p2;
  sum_t                        prefix_p2;
  sum_t      [DELAY_DEPTH-1:0] delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
    end else begin
      valid_p1 <= valid_i3;
      valid_p2 <= valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i3) begin
      tag_p1 <= tag_i3;
      {carry_p1, prefix_low_q} <= (SUM_SPLIT + 1)'(tag_i3.first ? '0 : prefix_low_q) +
          (SUM_SPLIT + 1)'(bin_power_i3[SUM_SPLIT-1:0]);
      high_p1 <= bin_power_i3[W_POWER_SUM-1:SUM_SPLIT];
    end
    if (valid_p1) begin
      tag_p2        <= tag_p1;
      low_p2        <= prefix_low_q;
      prefix_high_q <= (tag_p1.first ? '0 : prefix_high_q) + high_p1 + SUM_HIGH_W'(carry_p1);
    end
  end

  assign prefix_p2 = {prefix_high_q, low_p2};

  // The bins of a row are read without a gap, so entry i holds A(k - 1 - i)
  // while A(k) is in p2
  always_ff @(posedge clk) begin
    if (valid_p2) begin
      delay_q[0] <= prefix_p2;
      for (int i = 1; i < DELAY_DEPTH; i++) begin
        delay_q[i] <= delay_q[i-1];
      end
    end
  end

  // ==========================================================================
  // c0 to c2: run power A(k) - A(k - E) and code power A(k) - A(k - T)
  // ==========================================================================

  logic                       valid_c0;
  band_tag_t                  tag_c0;
  sum_t                       prefix_c0;
  sum_t                       run_tap_c0;
  sum_t                       code_tap_c0;
  logic                       valid_c1;
  band_tag_t                  tag_c1;
  sum_t                       prefix_c1;
  logic      [ SUM_SPLIT-1:0] run_low_c1;
  logic                       run_borrow_c1;
  logic      [SUM_HIGH_W-1:0] run_tap_high_c1;
  logic      [ SUM_SPLIT-1:0] code_low_c1;
  logic                       code_borrow_c1;
  logic      [SUM_HIGH_W-1:0] code_tap_high_c1;
  logic                       valid_c2;
  // verilator lint_off UNUSEDSIGNAL
  // The first flag is used up by the prefix sum
  band_tag_t                  tag_c2;
  // verilator lint_on UNUSEDSIGNAL
  sum_t                       prefix_c2;
  sum_t                       run_c2;
  sum_t                       code_c2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c0 <= 1'b0;
      valid_c1 <= 1'b0;
      valid_c2 <= 1'b0;
    end else begin
      valid_c0 <= valid_p2;
      valid_c1 <= valid_c0;
      valid_c2 <= valid_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      tag_c0      <= tag_p2;
      prefix_c0   <= prefix_p2;
      run_tap_c0  <= tag_p2.run_first ? '0 : delay_q[TAP_W'(runs_q-1'b1)];
      code_tap_c0 <= delay_q[TAP_W'(slots_q-1'b1)];
    end
    if (valid_c0) begin
      tag_c1 <= tag_c0;
      prefix_c1 <= prefix_c0;
      {run_borrow_c1, run_low_c1} <= {1'b0, prefix_c0[SUM_SPLIT-1:0]} -
          {1'b0, run_tap_c0[SUM_SPLIT-1:0]};
      {code_borrow_c1, code_low_c1} <= {1'b0, prefix_c0[SUM_SPLIT-1:0]} -
          {1'b0, code_tap_c0[SUM_SPLIT-1:0]};
      run_tap_high_c1 <= run_tap_c0[W_POWER_SUM-1:SUM_SPLIT];
      code_tap_high_c1 <= code_tap_c0[W_POWER_SUM-1:SUM_SPLIT];
    end
    if (valid_c1) begin
      tag_c2 <= tag_c1;
      prefix_c2 <= prefix_c1;
      run_c2 <= {
        prefix_c1[W_POWER_SUM-1:SUM_SPLIT] - run_tap_high_c1 - SUM_HIGH_W'(run_borrow_c1),
        run_low_c1
      };
      code_c2 <= {
        prefix_c1[W_POWER_SUM-1:SUM_SPLIT] - code_tap_high_c1 - SUM_HIGH_W'(code_borrow_c1),
        code_low_c1
      };
    end
  end

  // ==========================================================================
  // m: least run and greatest code power of the cell
  // ==========================================================================

  // Starts come in ascending order in each group, so only a strictly better
  // value replaces the kept one, which gives ties to the smallest s
  sum_t                    run_best_q;
  logic [BAND_INDEX_W-1:0] run_start_q;
  sum_t                    code_best_q;
  logic [BAND_INDEX_W-1:0] code_start_q;
  logic                    run_take;
  logic                    code_take;
  sum_t                    run_best_next;
  logic [BAND_INDEX_W-1:0] run_start_next;
  logic                    valid_m;
  logic [ BAND_CELL_W-1:0] cell_m;
  logic                    row_end_m;
  sum_t                    total_m;
  sum_t                    run_m;
  logic [BAND_INDEX_W-1:0] run_start_m;
  sum_t                    code_m;
  logic [BAND_INDEX_W-1:0] code_start_m;

  assign run_take       = tag_c2.run && (tag_c2.run_first || sum_less(run_c2, run_best_q));
  assign code_take      = tag_c2.code && (tag_c2.code_first || sum_less(code_best_q, code_c2));
  assign run_best_next  = run_take ? run_c2 : run_best_q;
  assign run_start_next = run_take ? tag_c2.run_start : run_start_q;

  always_ff @(posedge clk) begin
    if (valid_c2) begin
      run_best_q  <= run_best_next;
      run_start_q <= run_start_next;
      if (code_take) begin
        code_best_q  <= code_c2;
        code_start_q <= tag_c2.code_start;
      end
    end
  end

  // The last bin of a cell adds no code span, so code_best_q is final there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m <= 1'b0;
    end else begin
      valid_m <= valid_c2 && tag_c2.last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c2 && tag_c2.last) begin
      cell_m       <= tag_c2.index;
      row_end_m    <= tag_c2.row_end;
      total_m      <= prefix_c2;
      run_m        <= run_best_next;
      run_start_m  <= run_start_next;
      code_m       <= code_best_q;
      code_start_m <= code_start_q;
    end
  end

  // ==========================================================================
  // f1, f2: cell power of the least unwrapped run, low half first
  // ==========================================================================

  logic                    valid_f1;
  logic [ BAND_CELL_W-1:0] cell_f1;
  logic                    row_end_f1;
  logic [  SUM_HIGH_W-1:0] total_high_f1;
  logic [  SUM_HIGH_W-1:0] run_high_f1;
  logic [   SUM_SPLIT-1:0] power_low_f1;
  logic                    power_borrow_f1;
  logic [BAND_INDEX_W-1:0] run_start_f1;
  sum_t                    code_f1;
  logic [BAND_INDEX_W-1:0] code_start_f1;
  logic                    valid_f2;
  logic [ BAND_CELL_W-1:0] cell_f2;
  logic                    row_end_f2;
  sum_t                    power_f2;
  logic [BAND_INDEX_W-1:0] run_start_f2;
  sum_t                    code_f2;
  logic [BAND_INDEX_W-1:0] code_start_f2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1 <= 1'b0;
      valid_f2 <= 1'b0;
    end else begin
      valid_f1 <= valid_m;
      valid_f2 <= valid_f1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m) begin
      cell_f1 <= cell_m;
      row_end_f1 <= row_end_m;
      total_high_f1 <= total_m[W_POWER_SUM-1:SUM_SPLIT];
      run_high_f1 <= run_m[W_POWER_SUM-1:SUM_SPLIT];
      {power_borrow_f1, power_low_f1} <= {1'b0, total_m[SUM_SPLIT-1:0]} -
          {1'b0, run_m[SUM_SPLIT-1:0]};
      run_start_f1 <= run_start_m;
      code_f1 <= code_m;
      code_start_f1 <= code_start_m;
    end
    if (valid_f1) begin
      cell_f2       <= cell_f1;
      row_end_f2    <= row_end_f1;
      power_f2      <= {total_high_f1 - run_high_f1 - SUM_HIGH_W'(power_borrow_f1), power_low_f1};
      run_start_f2  <= run_start_f1;
      code_f2       <= code_f1;
      code_start_f2 <= code_start_f1;
    end
  end

  // ==========================================================================
  // f3: choice of s*, BAND and S_d
  // ==========================================================================

  // The least unwrapped run wins against the wrapped one when run <= total
  // - code, that is when code <= total - run, its own cell power. With E = 1
  // no start wraps.
  logic                    run_wins;
  logic [BAND_INDEX_W-1:0] choice_start;
  logic                    valid_f3;
  logic [ BAND_CELL_W-1:0] cell_f3;
  logic                    row_end_f3;
  sum_t                    sum_f3;
  logic [      BAND_W-1:0] band_f3;

  assign run_wins     = runs_q == BAND_INDEX_W'(1) || !sum_less(power_f2, code_f2);
  assign choice_start = run_wins ? run_start_f2 : code_start_f2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f3 <= 1'b0;
    end else begin
      valid_f3 <= valid_f2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f2) begin
      cell_f3    <= cell_f2;
      row_end_f3 <= row_end_f2;
      sum_f3     <= run_wins ? power_f2 : code_f2;
      band_f3    <= BAND_W'((choice_start + runs_q) & band_last_q);
    end
  end

  // ==========================================================================
  // f4 to f6: power word and power beats
  // ==========================================================================

  logic                                        valid_f4;
  logic [   BAND_CELL_W-1:0]                   cell_f4;
  logic                                        row_end_f4;
  sum_t                                        sum_f4;
  logic [POWER_BITLEN_W-1:0]                   bitlen_f4;
  logic [        BAND_W-1:0]                   band_f4;
  logic                                        valid_f5;
  logic [   BAND_CELL_W-1:0]                   cell_f5;
  logic                                        row_end_f5;
  logic [  POWER_WORD_W-1:0]                   power_f5;
  logic [  POWER_SLOT_W-1:0]                   slot_f5;
  logic                                        write_f5;
  logic [POWER_PER_BEAT-2:0][POWER_WORD_W-1:0] gather_q;
  logic [POWER_PER_BEAT-1:0][POWER_WORD_W-1:0] beat_words;
  logic                                        beat_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f4     <= 1'b0;
      valid_f5     <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      valid_f4     <= valid_f3;
      valid_f5     <= valid_f4;
      beat_valid_q <= valid_f5 && write_f5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f3) begin
      cell_f4    <= cell_f3;
      row_end_f4 <= row_end_f3;
      sum_f4     <= sum_f3;
      bitlen_f4  <= power_bitlen(sum_f3);
      band_f4    <= band_f3;
    end
    if (valid_f4) begin
      cell_f5    <= cell_f4;
      row_end_f5 <= row_end_f4;
      power_f5   <= power_word(sum_f4, bitlen_f4, band_f4);
    end
  end

  // A row of fewer than eight cells writes its one beat with zero words
  // past its last cell
  assign slot_f5  = cell_f5[POWER_SLOT_W-1:0];
  assign write_f5 = &slot_f5 || row_end_f5;

  always_comb begin
    for (int i = 0; i < POWER_PER_BEAT - 1; i++) begin
      if (POWER_SLOT_W'(i) == slot_f5) begin
        beat_words[i] = power_f5;
      end else if (POWER_SLOT_W'(i) < slot_f5) begin
        beat_words[i] = gather_q[i];
      end else begin
        beat_words[i] = '0;
      end
    end
    beat_words[POWER_PER_BEAT-1] = &slot_f5 ? power_f5 : '0;
  end

  always_ff @(posedge clk) begin
    if (valid_f5 && !write_f5) begin
      gather_q[slot_f5] <= power_f5;
    end
    if (valid_f5 && write_f5) begin
      band_cell_beat.half    <= half_q;
      band_cell_beat.addr    <= POWER_ADDR_W'(cell_f5 >> POWER_SLOT_W);
      band_cell_beat.row_end <= row_end_f5;
      band_cell_beat.data    <= beat_words;
    end
  end

  assign band_cell_beat_valid = beat_valid_q;
  assign row_done             = beat_valid_q && band_cell_beat.row_end;

endmodule
