// ----------------------------------------------------------------------------
// tb_dsp_harness.sv : shared clock, stimulus and check of rotation units
// ----------------------------------------------------------------------------

module tb_dsp_harness
  import hrs_pkg::*;
#(
    parameter int N_LANES         = 2,
    parameter int W_INPUT         = W_BE,
    parameter int W_RESULT        = W_BE,
    parameter int W_BIN           = 0,
    parameter int WATCHDOG_CYCLES = 2_000_000,

    localparam int W_BIN_PORT = W_BIN > 0 ? W_BIN : 1
) (
    output logic                                           clk,
    output logic                                           rst_n,
    output logic                                           be_en,
    output logic                                           in_valid,
    output logic          [   N_LANES-1:0][ 2*W_INPUT-1:0] in_data,
    output hrs_block_sb_t                                  in_sb,
    input  logic                                           out_valid,
    input  logic          [   N_LANES-1:0][2*W_RESULT-1:0] out_data,
    input  hrs_block_sb_t                                  out_sb,
    input  logic          [W_BIN_PORT-1:0]                 out_bin
);

  localparam int SB_W = $bits(hrs_block_sb_t);

  // ==========================================================================
  // Clock, reset and enable
  // ==========================================================================

  int     seed = 1;
  int     stall_percent = 25;
  int     gap_max = 3;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // Every enable draw comes from the seeded thread below
  initial begin
    be_en = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stall=%d", stall_percent));
    process::self().srandom(seed);
    fork
      forever begin
        @(negedge clk);
        be_en = ($urandom % 100) >= stall_percent;
      end
    join_none
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Vector files
  // ==========================================================================

  string folder;
  int    stim_file;
  int    expect_file;
  int    sent = 0;
  int    received = 0;
  int    errors = 0;

  initial begin
    in_valid = 1'b0;
    in_sb    = '0;
    in_data  = '0;
  end

  // Reseeds the calling thread, so that its gap draws stay apart from the
  // enable draws
  task automatic open_vectors();
    int code;
    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "no +vectors=DIR");
    void'($value$plusargs("gap=%d", gap_max));
    if ($value$plusargs("seed=%d", code)) process::self().srandom(code + 1);
    stim_file   = $fopen({folder, "/in.hex"}, "r");
    expect_file = $fopen({folder, "/out.hex"}, "r");
    if (stim_file == 0 || expect_file == 0) $fatal(1, "vector files missing in %s", folder);
  endtask

  task automatic release_reset();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start();
    open_vectors();
    release_reset();
  endtask

  // Returns -1 at the end of the file
  function automatic int next_command();
    int command;
    return $fscanf(stim_file, "%d", command) == 1 ? command : -1;
  endfunction

  function automatic void read_setting(input string kind, output int slot, output int field,
                                       output logic [W_FD-1:0] value);
    if ($fscanf(stim_file, "%h %h %h", slot, field, value) != 3) $fatal(1, "bad %s line", kind);
  endfunction

  // ==========================================================================
  // Sample stream
  // ==========================================================================

  task automatic send(input logic [SB_W-1:0] sb, input logic [N_LANES*2*W_INPUT-1:0] data);
    hrs_block_sb_t block_sb;
    block_sb = sb;
    if (block_sb.first) begin
      @(negedge clk);
      in_valid = 1'b0;
      repeat ($urandom % (gap_max + 1)) @(negedge clk);
    end else begin
      @(negedge clk);
    end
    in_valid = 1'b1;
    in_sb    = block_sb;
    in_data  = data;
    do @(posedge clk); while (!be_en);
    sent++;
  endtask

  task automatic send_sample();
    logic [SB_W-1:0] sb;
    logic [N_LANES*2*W_INPUT-1:0] data;
    if ($fscanf(stim_file, "%h %h", sb, data) != 2) begin
      $fatal(1, "bad sample line after %0d samples", sent);
    end
    send(sb, data);
  endtask

  task automatic idle();
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // ==========================================================================
  // Check
  // ==========================================================================

  function automatic void fail(input string message);
    $error("%s", message);
    errors++;
  endfunction

  // Only the first ten are printed
  function automatic void mismatch(input string message);
    if (errors < 10) $error("%s", message);
    errors++;
  endfunction

  always @(posedge clk) begin
    logic [SB_W-1:0] expect_sb;
    logic [N_LANES*2*W_RESULT-1:0] expect_data;
    logic [W_BIN_PORT-1:0] expect_bin;
    bit found;
    string actual;
    string expected;
    if (rst_n && be_en && out_valid) begin
      expect_bin = '0;
      if (W_BIN > 0) begin
        found = $fscanf(expect_file, "%h %h %h", expect_sb, expect_bin, expect_data) == 3;
      end else begin
        found = $fscanf(expect_file, "%h %h", expect_sb, expect_data) == 2;
      end
      if (!found) begin
        fail($sformatf("output %0d beyond the expected results", received));
      end else if (expect_sb != out_sb || expect_data != out_data ||
                   (W_BIN > 0 && expect_bin != out_bin)) begin
        if (W_BIN > 0) begin
          actual   = $sformatf("sb %h bin %0d data %h", out_sb, out_bin, out_data);
          expected = $sformatf("sb %h bin %0d data %h", expect_sb, expect_bin, expect_data);
        end else begin
          actual   = $sformatf("sb %h data %h", out_sb, out_data);
          expected = $sformatf("sb %h data %h", expect_sb, expect_data);
        end
        mismatch($sformatf("output %0d: %s, expected %s", received, actual, expected));
      end
      received++;
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  task automatic report(input bit complete, input string summary);
    if (errors == 0 && complete) begin
      $display("%s", summary);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors, %s", errors, summary);
    end
    $finish;
  endtask

  task automatic conclude();
    int leftover;
    idle();
    repeat (200) @(posedge clk);
    if ($fscanf(expect_file, "%h", leftover) == 1) begin
      fail($sformatf("expected results left after %0d outputs", received));
    end
    report(received > 0, $sformatf("%0d samples, %0d outputs, %0d cycles", sent, received, cycle));
  endtask

endmodule
