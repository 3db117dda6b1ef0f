// ----------------------------------------------------------------------------
// tb_fft.sv : FFT engine testbench, file driven with random stalls
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_fft #(
    parameter int  N_LANES   = 2,
    parameter int  LOG2_NMAX = 11,
    parameter int  LOG2_NMIN = hrs_pkg::MIN_LOG2N,
    parameter int  W_IN      = 22,
    parameter int  W_OUT     = 22,
    parameter bit  INVERSE   = 1'b0,
    parameter bit  FIXED     = 1'b0,
    parameter type SB_T      = hrs_pkg::hrs_block_sb_t
);

  localparam int IN_W = N_LANES * 2 * W_IN;
  localparam int OUT_W = N_LANES * 2 * W_OUT;
  localparam int REPORT_LIMIT = 10;
  // Unchecked blocks of the smallest size for N_MAX advances, which reach the
  // last stages but leave none before the reset
  localparam int JUNK_BLOCKS = 1 << (LOG2_NMAX - LOG2_NMIN);
  // Unchecked input stays inside sqrt(2) * 2^20 in every engine
  localparam logic [IN_W-1:0] JUNK_MASK = {N_LANES * 2{{(W_IN - 19) {1'b0}}, {19{1'b1}}}};
  localparam int SB_W = $bits(SB_T);

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================

  logic                            clk;
  logic                            rst_n;
  logic                            be_en;
  logic                            fft_in_valid;
  logic [N_LANES-1:0][ 2*W_IN-1:0] fft_in_data;
  SB_T                             fft_in_sb;
  logic                            fft_out_valid;
  logic [N_LANES-1:0][2*W_OUT-1:0] fft_out_data;
  SB_T                             fft_out_sb;
  logic                            fft_empty;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  hrs_fft #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX),
      .LOG2_NMIN(LOG2_NMIN),
      .W_IN     (W_IN),
      .W_OUT    (W_OUT),
      .INVERSE  (INVERSE),
      .FIXED    (FIXED),
      .SB_T     (SB_T)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .be_en        (be_en),
      .fft_in_valid (fft_in_valid),
      .fft_in_data  (fft_in_data),
      .fft_in_sb    (fft_in_sb),
      .fft_out_valid(fft_out_valid),
      .fft_out_data (fft_out_data),
      .fft_out_sb   (fft_out_sb),
      .fft_empty    (fft_empty)
  );

  // ==========================================================================
  // Settings
  // ==========================================================================

  string  stim_path;
  string  expect_path;
  string  dump_path;
  int     stall_percent;
  longint cycle_limit;
  int     blocks_total;
  int     errors;
  int     blocks_seen;
  longint advance_count;
  longint cycle_count;
  longint first_in_advance[$];
  int     latency_by_size [int];
  bit     driver_done;
  bit     junk;

  int     seed;
  bit     drain;
  int     reset_at;
  int     min_inside;
  int     most_inside;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // With +drain a new size waits until the engine is empty
    drain = $test$plusargs("drain");
    // Before this block the engine is drained, filled with unchecked blocks
    // and reset while they are inside
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("min_inside=%d", min_inside)) min_inside = 0;
    void'($urandom(seed));
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("expect=%s", expect_path)) expect_path = "expect.txt";
    if (!$value$plusargs("dump=%s", dump_path)) dump_path = "dump.txt";
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 4_000_000;
  end

  // ==========================================================================
  // Sideband
  // ==========================================================================

  // The stimulus gives the passed-through fields as one random payload, so
  // the same testbench serves every sideband type
  function automatic SB_T with_fields(input SB_T payload, input int log2n, input int exponent);
    SB_T sb;
    sb          = payload;
    sb.first    = 1'b0;
    sb.last     = 1'b0;
    sb.log2n    = $bits(sb.log2n)'(log2n);
    sb.exponent = $bits(sb.exponent)'(exponent);
    return sb;
  endfunction

  function automatic SB_T framed(input SB_T sb);
    SB_T body;
    body       = sb;
    body.first = 1'b0;
    body.last  = 1'b0;
    return body;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  // One clock: inputs change on the falling edge, be_en is random
  task automatic step(input logic valid, input logic [IN_W-1:0] data, input SB_T sb,
                      output logic moved);
    @(negedge clk);
    be_en        = $urandom_range(99) >= stall_percent;
    fft_in_valid = valid;
    fft_in_data  = data;
    fft_in_sb    = sb;
    @(posedge clk);
    moved = be_en;
  endtask

  task automatic idle_advances(input int count);
    logic moved;
    int   done;
    done = 0;
    while (done < count) begin
      step(1'b0, 'x, '0, moved);
      if (moved) done++;
    end
  endtask

  task automatic wait_empty();
    logic moved;
    do begin
      step(1'b0, 'x, '0, moved);
    end while (!fft_empty);
  endtask

  task automatic send_block(input int fd, input int log2n, input SB_T sb);
    logic [IN_W-1:0] word;
    logic            moved;
    int              size;
    size = 1 << log2n;
    for (int t = 0; t < size; t++) begin
      if ($fscanf(fd, "%h\n", word) != 1) $fatal(1, "stimulus ends inside a block");
      sb.first = t == 0;
      sb.last  = t == size - 1;
      do begin
        step(1'b1, word, sb, moved);
      end while (!moved);
    end
  endtask

  // Unchecked blocks of the smallest size, back to back, then a reset while
  // they are inside. Their tags are left in every delay line, RAMs included.
  task automatic reset_inside(input int blocks);
    SB_T  sb;
    logic moved;
    int   size;
    size = 1 << LOG2_NMIN;
    junk = 1'b1;
    for (int b = 0; b < blocks; b++) begin
      sb          = '0;
      sb.log2n    = $bits(sb.log2n)'(LOG2_NMIN);
      sb.exponent = hrs_pkg::W_EXP'(-10);
      for (int t = 0; t < size; t++) begin
        sb.first = t == 0;
        sb.last  = t == size - 1;
        do begin
          step(1'b1, IN_W'({$urandom(), $urandom(), $urandom(), $urandom()}) & JUNK_MASK, sb,
               moved);
        end while (!moved);
      end
    end
    @(negedge clk);
    be_en        = 1'b0;
    fft_in_valid = 1'b0;
    rst_n        = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    junk  = 1'b0;
  endtask

  initial begin : driver
    int          fd;
    int          log2n;
    int          gap;
    int          exponent;
    logic [63:0] payload;
    int          previous_log2n;
    SB_T         sb;

    // Reset is asserted after time zero so the asynchronous reset sees an edge
    rst_n        = 1'b1;
    be_en        = 1'b0;
    fft_in_valid = 1'b0;
    fft_in_data  = '0;
    fft_in_sb    = '0;
    driver_done  = 1'b0;
    junk         = 1'b0;
    #0.001 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    if ($fscanf(fd, "C %d\n", blocks_total) != 1) $fatal(1, "no block count in %s", stim_path);
    previous_log2n = 0;
    for (int b = 0; b < blocks_total; b++) begin
      if ($fscanf(fd, "B %d %d %d %h\n", log2n, gap, exponent, payload) != 4) begin
        $fatal(1, "bad block header %0d", b);
      end
      if (previous_log2n != 0 && log2n != previous_log2n && drain) wait_empty();
      if (b == reset_at) begin
        wait_empty();
        reset_inside(JUNK_BLOCKS);
      end
      previous_log2n = log2n;
      idle_advances(gap);
      sb = with_fields(SB_T'(payload[SB_W-1:0]), log2n, exponent);
      send_block(fd, log2n, sb);
    end
    $fclose(fd);
    driver_done = 1'b1;
    forever idle_advances(1);
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================

  int  expect_fd;
  int  dump_fd;
  int  out_index;
  int  out_size;
  SB_T expect_sb;

  initial begin
    expect_fd = $fopen(expect_path, "r");
    if (expect_fd == 0) $fatal(1, "cannot open %s", expect_path);
    dump_fd = $fopen(dump_path, "w");
    if (dump_fd == 0) $fatal(1, "cannot open %s", dump_path);
    out_index   = 0;
    out_size    = 0;
    errors      = 0;
    blocks_seen = 0;
    most_inside = 0;
  end

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) $error("%s", text);
  endtask

  task automatic read_expect_header();
    int          log2n;
    int          exponent;
    logic [63:0] payload;
    if ($fscanf(expect_fd, "B %d %d %h\n", log2n, exponent, payload) != 3)
      $fatal(1, "expected output ends early");
    expect_sb = with_fields(SB_T'(payload[SB_W-1:0]), log2n, exponent);
    out_size  = 1 << log2n;
  endtask

  always @(posedge clk) begin
    if (rst_n && be_en) begin
      advance_count <= advance_count + 1;
      if (fft_in_valid && fft_in_sb.first && !junk) first_in_advance.push_back(advance_count);
      if (fft_out_valid) check_output();
      if (int'(dut.sb_count) > most_inside) most_inside = int'(dut.sb_count);
    end
  end

  task automatic check_output();
    logic        [         OUT_W-1:0] want;
    int                               latency;
    logic signed [hrs_pkg::W_EXP-1:0] exponent;
    if (fft_out_sb.first) begin
      if (out_index != 0) report($sformatf("block %0d: first at bin %0d", blocks_seen, out_index));
      read_expect_header();
      out_index = 0;
      latency   = int'(advance_count - first_in_advance.pop_front());
      if (!latency_by_size.exists(int'(fft_out_sb.log2n))) begin
        latency_by_size[int'(fft_out_sb.log2n)] = latency;
      end else if (latency_by_size[int'(fft_out_sb.log2n)] != latency) begin
        report($sformatf(
               "block %0d: latency %0d, earlier blocks of this size %0d",
               blocks_seen,
               latency,
               latency_by_size[int'(fft_out_sb.log2n)]
               ));
      end
      exponent = fft_out_sb.exponent;
      $fdisplay(dump_fd, "B %0d %0d", fft_out_sb.log2n, exponent);
    end
    if ($fscanf(expect_fd, "%h\n", want) != 1) $fatal(1, "expected output ends early");
    $fdisplay(dump_fd, "%h", fft_out_data);
    if (fft_out_data !== want) begin
      report($sformatf(
             "block %0d bin %0d: data %h, expected %h", blocks_seen, out_index, fft_out_data, want
             ));
    end
    if (framed(fft_out_sb) !== framed(expect_sb)) begin
      report($sformatf(
             "block %0d bin %0d: sideband %p, expected %p",
             blocks_seen,
             out_index,
             fft_out_sb,
             expect_sb
             ));
    end
    if (fft_out_sb.last !== (out_index == out_size - 1)) begin
      report($sformatf("block %0d bin %0d: last flag %b", blocks_seen, out_index, fft_out_sb.last));
    end
    out_index++;
    if (out_index == out_size) begin
      out_index = 0;
      blocks_seen++;
    end
  endtask

  // ==========================================================================
  // Checker feed
  // ==========================================================================

  // The bound checker's hold rules read the sidebands as bits without first
  // and last. Those bits change no port, so they are compared here, or a
  // fault in them would silence the rules unseen.
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.in_sb_body !== framed(fft_in_sb)) begin
        report($sformatf("checker input bits %h, sideband %p", dut.in_sb_body, fft_in_sb));
      end
      if (dut.out_sb_body !== framed(fft_out_sb)) begin
        report($sformatf("checker output bits %h, sideband %p", dut.out_sb_body, fft_out_sb));
      end
    end
  end

  // ==========================================================================
  // End of test and cycle limit
  // ==========================================================================

  initial advance_count = 0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > cycle_limit) begin
      $fatal(1, "watchdog: %0d cycles, %0d of %0d blocks out", cycle_count, blocks_seen,
             blocks_total);
    end
    if (driver_done && blocks_seen == blocks_total && fft_empty) begin
      foreach (latency_by_size[n]) begin
        $display("latency log2n=%0d: %0d advances from first input to first output", n,
                 latency_by_size[n]);
      end
      $display("most blocks inside the engine at once: %0d", most_inside);
      if (most_inside < min_inside) begin
        report($sformatf("at most %0d blocks inside, the test needs %0d", most_inside, min_inside));
      end
      $display("blocks %0d, errors %0d", blocks_seen, errors);
      $fclose(dump_fd);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
  end

  initial cycle_count = 0;

endmodule
