// ----------------------------------------------------------------------------
// tb_dsp_sincos.sv : sine and cosine generator unit testbench
// ----------------------------------------------------------------------------

module tb_dsp_sincos;

  import hrs_pkg::*;

  localparam int LATENCY = 20;
  localparam int WATCHDOG_CYCLES = 1_000_000;

  // ==========================================================================
  // Clock and enable
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  logic   en = 1'b0;
  int     stall_percent = 25;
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
        en = ($urandom % 100) >= stall_percent;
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

  logic      [W_PHASE-1:0] phase = '0;
  hrs_trig_t               trig;

  hrs_sincos #(
      .LATENCY(LATENCY)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .en             (en),
      .sincos_in_phase(phase),
      .sincos_out_trig(trig)
  );

  // ==========================================================================
  // Stimulus and check
  // ==========================================================================

  string                folder;
  logic  [ W_PHASE-1:0] phases            [$];
  logic  [2*W_TRIG-1:0] results           [$];
  int                   enabled_edges = 0;
  int                   errors = 0;
  bit                   loaded = 1'b0;

  initial begin
    int stim_file;
    int expect_file;
    logic [W_PHASE-1:0] next_phase;
    logic [2*W_TRIG-1:0] next_result;

    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "no +vectors=DIR");
    stim_file   = $fopen({folder, "/in.hex"}, "r");
    expect_file = $fopen({folder, "/out.hex"}, "r");
    if (stim_file == 0 || expect_file == 0) $fatal(1, "vector files missing in %s", folder);
    while ($fscanf(stim_file, "%h", next_phase) == 1) phases.push_back(next_phase);
    while ($fscanf(expect_file, "%h", next_result) == 1) results.push_back(next_result);
    if (phases.size() == 0 || phases.size() != results.size()) begin
      $fatal(1, "%0d phases and %0d results", phases.size(), results.size());
    end
    phase  = phases[0];
    loaded = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  // The result shown at an enabled edge belongs to the phase taken LATENCY
  // enabled edges before
  always @(posedge clk) begin
    int index;
    if (rst_n && en) begin
      index = enabled_edges - LATENCY;
      if (index >= 0 && index < phases.size()) begin
        if (results[index] != trig) begin
          if (errors < 10) begin
            $error("phase %h: c %0d s %0d, expected c %0d s %0d", phases[index], trig.c, trig.s,
                   $signed(results[index][W_TRIG-1:0]), $signed(results[index][2*W_TRIG-1:W_TRIG]));
          end
          errors++;
        end
      end
      phase <= enabled_edges + 1 < phases.size() ? phases[enabled_edges+1] : '0;
      enabled_edges++;
      if (index + 1 >= phases.size()) begin
        if (errors == 0) begin
          $display("%0d phases checked", phases.size());
          $display("TEST PASSED");
        end else begin
          $fatal(1, "TEST FAILED: %0d errors in %0d phases", errors, phases.size());
        end
        $finish;
      end
    end
  end

endmodule
