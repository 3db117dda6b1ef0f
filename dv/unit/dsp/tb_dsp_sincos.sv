// ----------------------------------------------------------------------------
// tb_dsp_sincos.sv : sine and cosine generator unit testbench
// ----------------------------------------------------------------------------

module tb_dsp_sincos;

  import hrs_pkg::*;

  localparam int LATENCY = 20;

  // ==========================================================================
  // Harness and unit
  // ==========================================================================

  logic                    clk;
  logic                    rst_n;
  logic                    en;
  logic      [W_PHASE-1:0] phase = '0;
  hrs_trig_t               trig;

  // The generator has no sample stream, so only the clock, reset and enable
  // of the harness are used
  tb_dsp_harness #(
      .WATCHDOG_CYCLES(1_000_000)
  ) harness (
      .clk      (clk),
      .rst_n    (rst_n),
      .be_en    (en),
      .in_valid (),
      .in_data  (),
      .in_sb    (),
      .out_valid(1'b0),
      .out_data ('0),
      .out_sb   ('0),
      .out_bin  (1'b0)
  );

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
  // Stimulus
  // ==========================================================================

  logic [ W_PHASE-1:0] phases            [$];
  logic [2*W_TRIG-1:0] results           [$];
  int                  enabled_edges = 0;

  initial begin
    logic [ W_PHASE-1:0] next_phase;
    logic [2*W_TRIG-1:0] next_result;

    harness.open_vectors();
    while ($fscanf(harness.stim_file, "%h", next_phase) == 1) phases.push_back(next_phase);
    while ($fscanf(harness.expect_file, "%h", next_result) == 1) results.push_back(next_result);
    if (phases.size() == 0 || phases.size() != results.size()) begin
      $fatal(1, "%0d phases and %0d results", phases.size(), results.size());
    end
    phase = phases[0];
    harness.release_reset();
  end

  // ==========================================================================
  // Check
  // ==========================================================================

  // The result shown at an enabled edge belongs to the phase taken LATENCY
  // enabled edges before
  always @(posedge clk) begin
    int index;
    hrs_trig_t expected;
    if (rst_n && en) begin
      index = enabled_edges - LATENCY;
      if (index >= 0 && index < phases.size() && results[index] != trig) begin
        expected = results[index];
        harness.mismatch($sformatf(
                         "phase %h: c %0d s %0d, expected c %0d s %0d",
                         phases[index],
                         trig.c,
                         trig.s,
                         expected.c,
                         expected.s
                         ));
      end
      phase <= enabled_edges + 1 < phases.size() ? phases[enabled_edges+1] : '0;
      enabled_edges++;
      if (index + 1 >= phases.size()) begin
        harness.report(1'b1, $sformatf("%0d phases checked", phases.size()));
      end
    end
  end

endmodule
