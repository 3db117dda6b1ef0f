// ----------------------------------------------------------------------------
// tb_rotate.sv : TDM rotation test against the reference words
// ----------------------------------------------------------------------------

module tb_rotate
  import hrs_frame_pkg::*;
#(
    parameter int N_LANES  = 2,
    parameter int WATCHDOG = 2_000_000
);

  localparam int LATENCY = 30;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  hrs_job_run_t [JOB_COPIES-1:0]               job_run;
  logic                                        cell_dop_en;
  logic                                        fft_rotate_valid;
  logic         [   N_LANES-1:0][2*W_DOUT-1:0] fft_rotate_data;
  hrs_dop_sb_t                                 fft_rotate_sb;
  logic                                        rotate_cell_valid;
  logic         [   N_LANES-1:0][2*W_DOUT-1:0] rotate_cell_data;
  hrs_dop_sb_t                                 rotate_cell_sb;

  hrs_tdm_rotate #(
      .N_LANES(N_LANES),
      .LATENCY(LATENCY)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_run          (job_run),
      .cell_dop_en      (cell_dop_en),
      .fft_rotate_valid (fft_rotate_valid),
      .fft_rotate_data  (fft_rotate_data),
      .fft_rotate_sb    (fft_rotate_sb),
      .rotate_cell_valid(rotate_cell_valid),
      .rotate_cell_data (rotate_cell_data),
      .rotate_cell_sb   (rotate_cell_sb)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int          errors = 0;
  int unsigned seed;
  int          stall_pct;
  int          bubble_pct;
  int          reset_every;
  string       folder;
  longint      advances = 0;
  int          checked = 0;
  int          resets = 0;
  int          outstanding  [JOB_COPIES] = '{0, 0};

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  typedef struct {
    logic [N_LANES-1:0][2*W_DOUT-1:0] data;
    hrs_dop_sb_t                      sb;
    longint                           advance;
  } expect_t;

  expect_t expected[$];

  always @(posedge clk) begin
    if (rst_n && cell_dop_en) advances <= advances + 1;
  end

  // Random stalls of the enable
  always @(negedge clk) cell_dop_en <= $urandom_range(0, 99) >= stall_pct;

  // ==========================================================================
  // Monitor
  // ==========================================================================

  always @(posedge clk) begin
    expect_t want;
    if (rst_n && cell_dop_en && rotate_cell_valid) begin
      if (expected.size() == 0) begin
        fail("output bin without an input");
      end else begin
        want = expected.pop_front();
        outstanding[want.sb.copy]--;
        checked++;
        if (advances - want.advance != LATENCY)
          fail($sformatf("bin left %0d advances after it entered", advances - want.advance));
        if (rotate_cell_sb != want.sb)
          fail($sformatf("sideband %p, expected %p", rotate_cell_sb, want.sb));
        for (int lane = 0; lane < N_LANES; lane++) begin
          if (rotate_cell_data[lane] != want.data[lane])
            fail($sformatf(
                 "row %0d slot %0d lane %0d: %h, expected %h (%s)",
                 want.sb.row,
                 want.sb.slot,
                 lane,
                 rotate_cell_data[lane],
                 want.data[lane],
                 job_run[want.sb.copy].mode == MODE_TDM ? "TDM" : "pass-through"
                 ));
        end
      end
    end
  end

  // ==========================================================================
  // Driver
  // ==========================================================================

  // Offers one bin until an advance takes it
  task automatic send_bin(input logic [N_LANES-1:0][2*W_DOUT-1:0] data, input hrs_dop_sb_t sb,
                          input logic [N_LANES-1:0][2*W_DOUT-1:0] want);
    expect_t entry;
    while ($urandom_range(
        0, 99
    ) < bubble_pct) begin
      fft_rotate_valid = 1'b0;
      fft_rotate_data  = {N_LANES{$urandom(), $urandom()}};
      do @(posedge clk); while (!cell_dop_en);
      @(negedge clk);
    end
    fft_rotate_valid = 1'b1;
    fft_rotate_data  = data;
    fft_rotate_sb    = sb;
    do @(posedge clk); while (!cell_dop_en);
    entry.data    = want;
    entry.sb      = sb;
    entry.advance = advances;
    expected.push_back(entry);
    outstanding[sb.copy]++;
    @(negedge clk);
    fft_rotate_valid = 1'b0;
  endtask

  // Reset with bins in flight, which are then lost
  task automatic reset_now();
    rst_n = 1'b0;
    fft_rotate_valid = 1'b0;
    repeat (3) @(negedge clk);
    expected.delete();
    outstanding = '{0, 0};
    rst_n = 1'b1;
    resets++;
    @(negedge clk);
  endtask

  task automatic run_cases();
    int fd;
    int got;
    string kind;
    int copy;
    int mode;
    int slots;
    int log2nd;
    int fields[10];
    logic [31:0] words[4*N_LANES];
    logic [N_LANES-1:0][2*W_DOUT-1:0] data;
    logic [N_LANES-1:0][2*W_DOUT-1:0] want;
    hrs_dop_sb_t block_sb;
    hrs_dop_sb_t sb;
    int bin;
    int n_d;
    int sent;
    bit skip;

    fd = $fopen({folder, "/cases.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", folder, "/cases.txt"});
      return;
    end
    sent = 0;
    n_d  = 16;
    bin  = 0;
    skip = 1'b0;
    forever begin
      got = $fscanf(fd, "%s", kind);
      if (got != 1 || kind == "E") break;
      if (kind == "J") begin
        got = $fscanf(fd, "%d %d %d %d", copy, mode, slots, log2nd);
        if (got != 4) fail("short job line");
        // A copy changes only once its bins have left
        while (outstanding[copy] != 0) @(negedge clk);
        job_run[copy].mode = hrs_job_mode_e'(mode);
        job_run[copy].slots = SLOT_COUNT_W'(slots);
        job_run[copy].log2nd = ND_LOG2_W'(log2nd);
        n_d = 1 << log2nd;
      end else if (kind == "B") begin
        got = 0;
        for (int f = 0; f < 10; f++) got += $fscanf(fd, "%d", fields[f]);
        if (got != 10) fail("short block line");
        block_sb            = '0;
        block_sb.row_first  = fields[0][0];
        block_sb.row_last   = fields[1][0];
        block_sb.job_last   = fields[2][0];
        block_sb.read_error = fields[3][0];
        block_sb.copy       = COPY_W'(fields[4]);
        block_sb.row        = ROW_W'(fields[5]);
        block_sb.vgroup     = VGROUP_W'(fields[6]);
        block_sb.slot       = TX_W'(fields[7]);
        block_sb.log2n      = ND_LOG2_W'(fields[8]);
        block_sb.exponent   = W_FEXP'(fields[9]);
        bin                 = 0;
        skip                = 1'b0;
      end else if (kind == "D") begin
        got = 0;
        for (int w = 0; w < 4 * N_LANES; w++) got += $fscanf(fd, "%h", words[w]);
        if (got != 4 * N_LANES) fail("short bin line");
        for (int lane = 0; lane < N_LANES; lane++) begin
          data[lane] = {words[2*lane+1], words[2*lane]};
          want[lane] = {words[2*N_LANES+2*lane+1], words[2*N_LANES+2*lane]};
        end
        sb       = block_sb;
        sb.first = bin == 0;
        sb.last  = bin == n_d - 1;
        bin++;
        if (!skip) begin
          send_bin(data, sb, want);
          sent++;
          // The rest of the block is dropped, and the next one starts clean
          if (reset_every != 0 && sent % reset_every == 0) begin
            reset_now();
            skip = 1'b1;
          end
        end
      end else begin
        fail({"unknown line ", kind});
        break;
      end
    end
    $fclose(fd);
    $display("%0d bins sent", sent);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int guard;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", folder)) folder = ".";
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("bubble=%d", bubble_pct)) bubble_pct = 0;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    void'($urandom(seed));
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    cell_dop_en      = 1'b0;
    fft_rotate_valid = 1'b0;
    fft_rotate_data  = '0;
    fft_rotate_sb    = '0;
    job_run          = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_cases();
    guard = 0;
    while (expected.size() != 0 && guard < 10 * LATENCY + 1000) begin
      @(negedge clk);
      guard++;
    end
    if (expected.size() != 0) fail($sformatf("%0d bins did not come out", expected.size()));
    repeat (2 * LATENCY) @(negedge clk);
    $display("%0d bins checked, %0d resets", checked, resets);
    if (checked == 0) fail("no bin checked");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
