// ----------------------------------------------------------------------------
// tb_dsp_compensate.sv : compensator unit testbench
// ----------------------------------------------------------------------------

module tb_dsp_compensate
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter bit STEP3     = 1'b0,
    parameter bit NORMALIZE = 1'b0
);

  localparam int W_DATA = NORMALIZE ? W_COND : W_BE;
  localparam int SB_W = $bits(hrs_block_sb_t);
  localparam int WATCHDOG_CYCLES = 2_000_000;

  // ==========================================================================
  // Clock, reset and enable
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic be_en = 1'b0;
  int stall_percent = 25;
  int gap_max = 3;
  longint cycle = 0;

  always #5 clk = ~clk;

  int seed = 1;

  // Every draw comes from threads of the seeded process below
  initial begin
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

  initial begin
    #1 rst_n = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  hrs_coef_t     [N_SLOTS-1:0]               slot_coef;
  logic                                      in_valid = 1'b0;
  logic          [N_LANES-1:0][2*W_DATA-1:0] in_data;
  hrs_block_sb_t                             in_sb;
  logic                                      out_valid;
  logic          [N_LANES-1:0][  2*W_BE-1:0] out_data;
  hrs_block_sb_t                             out_sb;

  hrs_compensate #(
      .N_LANES  (N_LANES),
      .W_IN     (W_DATA),
      .STEP3    (STEP3),
      .NORMALIZE(NORMALIZE)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_en         (be_en),
      .slot_coef     (slot_coef),
      .comp_in_valid (in_valid),
      .comp_in_data  (in_data),
      .comp_in_sb    (in_sb),
      .comp_out_valid(out_valid),
      .comp_out_data (out_data),
      .comp_out_sb   (out_sb)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  string folder;
  int    stim_file;
  int    expect_file;
  int    sent = 0;
  int    received = 0;
  int    errors = 0;
  int    expected_total = 0;
  bit    stimulus_done = 1'b0;

  task automatic send(input logic [SB_W-1:0] sb, input logic [N_LANES*2*W_DATA-1:0] data);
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
    in_sb = block_sb;
    in_data = data;
    do @(posedge clk); while (!be_en);
    sent++;
  endtask

  initial begin
    int code;
    int command;
    logic [SB_W-1:0] sb;
    logic [N_LANES*2*W_DATA-1:0] data;
    int slot;
    int field;
    logic [W_FD-1:0] value;

    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "no +vectors=DIR");
    void'($value$plusargs("gap=%d", gap_max));
    if ($value$plusargs("seed=%d", code)) process::self().srandom(code + 1);
    stim_file   = $fopen({folder, "/in.hex"}, "r");
    expect_file = $fopen({folder, "/out.hex"}, "r");
    if (stim_file == 0 || expect_file == 0) $fatal(1, "vector files missing in %s", folder);

    slot_coef = '0;
    in_sb = '0;
    in_data = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while ($fscanf(
        stim_file, "%d", command
    ) == 1) begin
      if (command == 0) begin
        code = $fscanf(stim_file, "%h %h", sb, data);
        if (code != 2) $fatal(1, "bad sample line after %0d samples", sent);
        send(sb, data);
      end else if (command == 1) begin
        code = $fscanf(stim_file, "%h %h %h", slot, field, value);
        if (code != 3) $fatal(1, "bad slot line");
        slot_coef[slot][field] = value;
      end else begin
        $fatal(1, "unknown command %0d", command);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    stimulus_done = 1'b1;
  end

  // ==========================================================================
  // Check
  // ==========================================================================

  always @(posedge clk) begin
    logic [SB_W-1:0] expect_sb;
    logic [N_LANES*2*W_BE-1:0] expect_data;
    if (rst_n && be_en && out_valid) begin
      if ($fscanf(expect_file, "%h %h", expect_sb, expect_data) != 2) begin
        $error("output %0d beyond the expected results", received);
        errors++;
      end else if (expect_sb != out_sb || expect_data != out_data) begin
        if (errors < 10) begin
          $error("output %0d: sb %h data %h, expected sb %h data %h", received, out_sb, out_data,
                 expect_sb, expect_data);
        end
        errors++;
      end
      received++;
    end
  end

  initial begin
    wait (stimulus_done);
    repeat (200) @(posedge clk);
    if ($fscanf(expect_file, "%h", expected_total) == 1) begin
      $error("expected results left after %0d outputs", received);
      errors++;
    end
    if (errors == 0 && received > 0) begin
      $display("%0d samples, %0d outputs, %0d cycles", sent, received, cycle);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d outputs", errors, received);
    end
    $finish;
  end

endmodule

// ============================================================================
// Configurations
// ============================================================================

module tb_dsp_compensate_step1;
  tb_dsp_compensate #(
      .N_LANES  (2),
      .STEP3    (1'b0),
      .NORMALIZE(1'b1)
  ) tb ();
endmodule

module tb_dsp_compensate_step3;
  tb_dsp_compensate #(
      .N_LANES  (2),
      .STEP3    (1'b1),
      .NORMALIZE(1'b0)
  ) tb ();
endmodule

module tb_dsp_compensate_small;
  tb_dsp_compensate #(
      .N_LANES  (1),
      .STEP3    (1'b0),
      .NORMALIZE(1'b1)
  ) tb ();
endmodule
