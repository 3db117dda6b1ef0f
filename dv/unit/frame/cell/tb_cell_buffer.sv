// ----------------------------------------------------------------------------
// tb_cell_buffer.sv : cell buffer testbench, file driven with stalls
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_cell_buffer #(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2
);

  import hrs_frame_pkg::*;

  localparam int BIN_W = N_LANES * 2 * W_DOUT;
  localparam int REPORT_LIMIT = 10;

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================

  logic                                             clk;
  logic                                             rst_n;
  hrs_job_run_t   [   JOB_COPIES-1:0]               job_run;
  logic                                             cell_dop_en;
  logic                                             fft_cell_valid;
  logic           [      N_LANES-1:0][2*W_DOUT-1:0] fft_cell_data;
  hrs_dop_sb_t                                      fft_cell_sb;
  logic                                             cell_write_valid;
  logic           [FP_AXI_DATA_W-1:0]               cell_write_data;
  hrs_write_tag_t                                   cell_write_tag;
  logic                                             write_cell_ready;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  hrs_cell_buffer #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_run         (job_run),
      .cell_dop_en     (cell_dop_en),
      .fft_cell_valid  (fft_cell_valid),
      .fft_cell_data   (fft_cell_data),
      .fft_cell_sb     (fft_cell_sb),
      .cell_write_valid(cell_write_valid),
      .cell_write_data (cell_write_data),
      .cell_write_tag  (cell_write_tag),
      .write_cell_ready(write_cell_ready)
  );

  // ==========================================================================
  // Settings
  // ==========================================================================

  string  stim_path;
  string  expect_path;
  int     seed;
  int     ready_percent;
  int     min_stop_cycles;
  int     max_stop_cycles;
  longint cycle_limit;
  longint cycle_count;
  longint stop_cycles;
  int     errors;
  int     jobs_total;
  int     jobs_done;
  int     beats_seen;
  bit     driver_done;
  bit     skip_to_reset;
  bit     started;
  int     resets;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("expect=%s", expect_path)) expect_path = "expect.txt";
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    // Clocks with the Doppler path stopped that the test must see
    if (!$value$plusargs("min_stop=%d", min_stop_cycles)) min_stop_cycles = 0;
    // Clocks with the Doppler path stopped that the test allows
    if (!$value$plusargs("max_stop=%d", max_stop_cycles)) max_stop_cycles = -1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 2_000_000;
  end

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) $error("%s", text);
  endtask

  // ==========================================================================
  // FFT output model
  // ==========================================================================

  // The FFT output register moves on an advance only. A slot offered at a
  // falling edge is taken at the next rising edge when cell_dop_en is high
  // there, and cell_dop_en is a register, so its value at the falling edge
  // is the one the rising edge sees.
  task automatic offer(input logic valid, input logic [BIN_W-1:0] data, input hrs_dop_sb_t sb);
    @(negedge clk);
    fft_cell_valid = valid;
    fft_cell_data  = data;
    fft_cell_sb    = sb;
    while (!cell_dop_en) begin
      @(negedge clk);
    end
  endtask

  task automatic send_job(input int fd, input int job_index);
    int                       copy;
    int                       log2nd;
    int                       rows;
    int                       row;
    int                       read_error;
    int                       job_last;
    int                       exponent;
    int                       gap;
    int                       all_missing;
    hrs_job_run_t             run;
    hrs_dop_sb_t              sb;
    logic         [BIN_W-1:0] word;
    int                       id;
    longint                   frame;
    int                       bin_first;
    int                       bin_offset;
    int                       mode;
    int                       slots;
    int                       log2b;
    int                       missing;
    logic         [     47:0] table_bits;
    int                       reset_after;
    int                       blocks;
    int                       vgroup;
    int                       slot;
    int                       row_first;
    int                       row_last;

    if ($fscanf(
            fd,
            "J %d %d %d %d %d %d %d %d %d %d %d %d %h %d\n",
            copy,
            id,
            frame,
            bin_first,
            bin_offset,
            log2nd,
            mode,
            slots,
            log2b,
            missing,
            all_missing,
            rows,
            table_bits,
            reset_after
        ) != 14) begin
      $fatal(1, "bad job line %0d", job_index);
    end

    // A copy is reused only after the job before on it has left. A job
    // that ends in a reset starts once every earlier job has left, so the
    // beats it can give before the reset are a prefix of its own.
    while (jobs_done < job_index - (reset_after != 0 ? 0 : 1)) begin
      offer(1'b0, 'x, '0);
    end
    run             = '0;
    run.id          = JOB_ID_W'(id);
    run.frame       = 32'(frame);
    run.bin_first   = BIN_W'(bin_first);
    run.bin_offset  = BIN_W'(bin_offset);
    run.log2nd      = ND_LOG2_W'(log2nd);
    run.mode        = hrs_job_mode_e'(mode);
    run.slots       = SLOT_COUNT_W'(slots);
    run.log2b       = 3'(log2b);
    run.missing     = 16'(missing);
    run.all_missing = 1'(all_missing);
    run.rows        = ROW_COUNT_W'(rows);
    run.slot_tx     = table_bits;
    job_run[copy]   = run;

    for (int r = 0; r < rows; r++) begin
      if ($fscanf(fd, "R %d %d %d %d %d\n", row, read_error, job_last, exponent, blocks) != 5) begin
        $fatal(1, "bad row line in job %0d", job_index);
      end
      for (int g = 0; g < blocks; g++) begin
        if ($fscanf(fd, "B %d %d %d %d %d\n", gap, vgroup, slot, row_first, row_last) != 5) begin
          $fatal(1, "bad block line in job %0d", job_index);
        end
        repeat (gap) offer(1'b0, 'x, '0);
        sb            = '0;
        sb.row_first  = 1'(row_first);
        sb.row_last   = 1'(row_last);
        sb.slot       = TX_W'(slot);
        sb.job_last   = 1'(job_last);
        sb.read_error = 1'(read_error);
        sb.copy       = COPY_W'(copy);
        sb.row        = ROW_W'(row);
        sb.vgroup     = VGROUP_W'(vgroup);
        sb.log2n      = ND_LOG2_W'(log2nd);
        sb.exponent   = W_FEXP'(exponent);
        for (int d = 0; d < (1 << log2nd); d++) begin
          if ($fscanf(fd, "%h\n", word) != 1) $fatal(1, "stimulus ends inside a block");
          sb.first = d == 0;
          sb.last  = d == (1 << log2nd) - 1;
          offer(1'b1, word, sb);
        end
      end
    end

    // Reset under traffic, with the rows sent so far in flight
    if (reset_after != 0) begin
      offer(1'b0, 'x, '0);
      repeat ($urandom_range(80)) @(negedge clk);
      $display("reset in job %0d at cycle %0d", job_index, cycle_count);
      rst_n = 1'b0;
      skip_to_reset = 1'b1;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      resets++;
      jobs_done = job_index + 1;
    end
  endtask

  initial begin : driver
    int fd;
    rst_n          = 1'b1;
    fft_cell_valid = 1'b0;
    fft_cell_data  = '0;
    fft_cell_sb    = '0;
    job_run        = '0;
    driver_done    = 1'b0;
    skip_to_reset  = 1'b0;
    started        = 1'b0;
    resets         = 0;
    #0.001 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    started = 1'b1;

    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    if ($fscanf(fd, "J %d\n", jobs_total) != 1) $fatal(1, "no job count in %s", stim_path);
    for (int j = 0; j < jobs_total; j++) begin
      send_job(fd, j);
    end
    $fclose(fd);
    offer(1'b0, 'x, '0);
    driver_done = 1'b1;
  end

  // ==========================================================================
  // Cube writer model and checks
  // ==========================================================================

  int expect_fd;

  initial begin
    expect_fd = $fopen(expect_path, "r");
    if (expect_fd == 0) $fatal(1, "cannot open %s", expect_path);
    errors           = 0;
    jobs_done        = 0;
    beats_seen       = 0;
    write_cell_ready = 1'b0;
  end

  task automatic check_beat();
    int                       kind;
    int                       copy;
    int                       row;
    int                       region_last;
    int                       job_last;
    logic [FP_AXI_DATA_W-1:0] want;
    if ($fscanf(
            expect_fd, "%d %d %d %d %d %h\n", kind, copy, row, region_last, job_last, want
        ) != 6) begin
      report($sformatf("beat %0d: more beats than expected", beats_seen));
      return;
    end
    if (kind == 9) begin
      report($sformatf("beat %0d: a beat where a reset was expected", beats_seen));
      return;
    end
    if (int'(cell_write_tag.kind) != kind || int'(cell_write_tag.copy) != copy ||
        int'(cell_write_tag.row) != row || int'(cell_write_tag.region_last) != region_last ||
        int'(cell_write_tag.job_last) != job_last) begin
      report($sformatf(
             "beat %0d: tag %p, expected kind %0d copy %0d row %0d region_last %0d job_last %0d",
             beats_seen,
             cell_write_tag,
             kind,
             copy,
             row,
             region_last,
             job_last
             ));
    end
    if (cell_write_data !== want) begin
      report($sformatf(
             "beat %0d (kind %0d row %0d): data\n  %h\n expected\n  %h",
             beats_seen,
             kind,
             row,
             cell_write_data,
             want
             ));
    end
    if (cell_write_tag.job_last) jobs_done++;
    beats_seen++;
  endtask

  // Ready is drawn at the falling edge and the beat is judged there, since
  // both hold until the rising edge that transfers it
  // At a reset the rest of the interrupted job's beats are dropped
  always @(negedge clk) begin
    if (skip_to_reset) begin
      int kind;
      int copy;
      int row;
      int region_last;
      int job_last;
      logic [FP_AXI_DATA_W-1:0] data;
      kind = 0;
      while (kind != 9) begin
        if ($fscanf(
                expect_fd, "%d %d %d %d %d %h\n", kind, copy, row, region_last, job_last, data
            ) != 6) begin
          $fatal(1, "no reset marker in %s", expect_path);
        end
      end
      skip_to_reset = 1'b0;
    end
    // The clock's first edge can come before the first reset
    if (rst_n && started) begin
      write_cell_ready = $urandom_range(99) < ready_percent;
      if (cell_write_valid && write_cell_ready) check_beat();
      if (!cell_dop_en) stop_cycles++;
    end
  end

  // ==========================================================================
  // End of test and cycle limit
  // ==========================================================================

  initial cycle_count = 0;
  initial stop_cycles = 0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > cycle_limit) begin
      $fatal(1, "watchdog: %0d cycles, %0d beats out, %0d of %0d jobs done", cycle_count,
             beats_seen, jobs_done, jobs_total);
    end
    if (driver_done && jobs_done == jobs_total && !cell_write_valid) begin
      int extra;
      int kind;
      extra = $fscanf(expect_fd, "%d", kind);
      if (extra == 1) report("beats expected after the last job ended");
      $display("beats %0d, clocks with the Doppler path stopped %0d, cycles %0d, resets %0d",
               beats_seen, stop_cycles, cycle_count, resets);
      if (max_stop_cycles >= 0 && stop_cycles > max_stop_cycles) begin
        report($sformatf(
               "Doppler path stopped %0d clocks, the test allows %0d", stop_cycles, max_stop_cycles
               ));
      end
      if (stop_cycles < min_stop_cycles) begin
        report($sformatf(
               "Doppler path stopped %0d clocks, the test needs %0d", stop_cycles, min_stop_cycles
               ));
      end
      $display("errors %0d", errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
  end

endmodule
