// ----------------------------------------------------------------------------
// tb_fe_condition.sv : conditioner against the Python reference
// ----------------------------------------------------------------------------

module tb_fe_condition;
  import hrs_pkg::*;

  localparam int IN_W = 184;
  localparam int OUT_W = 236;
  localparam int CFG_W = 560;
  localparam int CFG_BITS = $bits(hrs_cond_cfg_t);
  localparam int WATCHDOG = 200000;
  localparam int MAX_LINES = 65536;
  localparam int MAX_FRAMES = 4096;

  logic                                              clk;
  logic                                              rst_n;
  logic                                              cond_in_valid;
  hrs_raw_sample_t  [COND_LANES-1:0]                 cond_in_data;
  logic             [COND_LANES-1:0]                 cond_in_clip;
  hrs_beat_tag_t                                     cond_in_tag;
  hrs_cond_cfg_t    [           1:0][COND_LANES-1:0] regs_cond_cfg;
  logic                                              parity;

  logic                                              ref_out_valid;
  hrs_cond_sample_t [  REF_LANE-1:0]                 ref_out_data;
  logic             [  REF_LANE-1:0]                 ref_out_clip;
  hrs_beat_tag_t                                     ref_out_tag;
  logic                                              ref_ref_valid;
  hrs_cond_sample_t                                  ref_ref_data;
  logic                                              ref_ref_clip;

  logic                                              plain_out_valid;
  hrs_cond_sample_t [  REF_LANE-1:0]                 plain_out_data;
  logic             [  REF_LANE-1:0]                 plain_out_clip;
  hrs_beat_tag_t                                     plain_out_tag;
  logic                                              plain_ref_valid;
  hrs_cond_sample_t                                  plain_ref_data;
  logic                                              plain_ref_clip;

  logic             [      IN_W-1:0]                 in_mem          [ MAX_LINES];
  logic             [     OUT_W-1:0]                 out_mem         [ MAX_LINES];
  logic             [     CFG_W-1:0]                 cfg_mem         [MAX_FRAMES];
  int                                                in_count;
  int                                                out_count;
  int                                                cfg_count;
  int                                                cycle;
  int                                                out_index;
  int                                                cfg_index;
  int                                                errors;
  string                                             vectors;

  // ==========================================================================
  // Devices
  // ==========================================================================

  hrs_condition #(
      .HAS_REF(1'b1)
  ) dut_ref (
      .clk           (clk),
      .rst_n         (rst_n),
      .cond_in_valid (cond_in_valid),
      .cond_in_data  (cond_in_data),
      .cond_in_clip  (cond_in_clip),
      .cond_in_tag   (cond_in_tag),
      .regs_cond_cfg (regs_cond_cfg),
      .cond_out_valid(ref_out_valid),
      .cond_out_data (ref_out_data),
      .cond_out_clip (ref_out_clip),
      .cond_out_tag  (ref_out_tag),
      .cond_ref_valid(ref_ref_valid),
      .cond_ref_data (ref_ref_data),
      .cond_ref_clip (ref_ref_clip)
  );

  hrs_condition #(
      .HAS_REF(1'b0)
  ) dut_plain (
      .clk           (clk),
      .rst_n         (rst_n),
      .cond_in_valid (cond_in_valid),
      .cond_in_data  (cond_in_data),
      .cond_in_clip  (cond_in_clip),
      .cond_in_tag   (cond_in_tag),
      .regs_cond_cfg (regs_cond_cfg),
      .cond_out_valid(plain_out_valid),
      .cond_out_data (plain_out_data),
      .cond_out_clip (plain_out_clip),
      .cond_out_tag  (plain_out_tag),
      .cond_ref_valid(plain_ref_valid),
      .cond_ref_data (plain_ref_data),
      .cond_ref_clip (plain_ref_clip)
  );

  // ==========================================================================
  // Clock and vectors
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  function automatic hrs_cond_cfg_t identity_cfg();
    hrs_cond_cfg_t cfg;
    cfg = '0;
    cfg.a = 18'sd65536;
    cfg.d = 18'sd65536;
    cfg.gr = 18'sd65536;
    return cfg;
  endfunction

  initial begin
    int handle;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $fatal(1, "no +vectors=DIR given");
    end
    handle = $fopen({vectors, "/cond_counts.txt"}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s/cond_counts.txt", vectors);
    end
    if ($fscanf(handle, "%d %d %d", in_count, out_count, cfg_count) != 3) begin
      $fatal(1, "bad cond_counts.txt");
    end
    $fclose(handle);
    if (in_count > MAX_LINES || cfg_count > MAX_FRAMES) begin
      $fatal(1, "vector set larger than the testbench arrays");
    end
    $readmemh({vectors, "/cond_in.hex"}, in_mem, 0, in_count - 1);
    $readmemh({vectors, "/cond_out.hex"}, out_mem, 0, out_count - 1);
    $readmemh({vectors, "/cond_cfg.hex"}, cfg_mem, 0, cfg_count > 0 ? cfg_count - 1 : 0);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Register model: a frame pulse loads the next set into the idle parity
  // at the end of the pulse cycle, and beats of that cycle take the new one.
  always_comb begin
    logic [IN_W-1:0] word;
    word                  = (cycle >= 0 && cycle < in_count) ? in_mem[cycle] : '0;
    cond_in_data          = word[159:0];
    cond_in_clip          = word[164:160];
    cond_in_valid         = word[165] & rst_n;
    cond_in_tag.store     = word[167];
    cond_in_tag.bank      = word[168];
    cond_in_tag.index     = word[179:169];
    cond_in_tag.ref_valid = word[180];
    cond_in_tag.parity    = word[166] ? ~parity : parity;
  end

  always @(posedge clk) begin
    if (rst_n && cycle >= 0 && cycle < in_count && in_mem[cycle][166]) begin
      for (int lane = 0; lane < COND_LANES; lane++) begin
        regs_cond_cfg[~parity][lane] <= cfg_mem[cfg_index][lane*CFG_BITS+:CFG_BITS];
      end
      parity <= ~parity;
      cfg_index <= cfg_index + 1;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) begin
      $error("cycle %0d: %s", cycle, text);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && ref_out_valid) begin
      logic [OUT_W-1:0] expect_word;
      if (out_index >= out_count) begin
        fail("output beyond the expected count");
      end else begin
        expect_word = out_mem[out_index];
        if (ref_out_data !== expect_word[143:0]) begin
          fail($sformatf(
               "beat %0d data %h, expected %h", out_index, ref_out_data, expect_word[143:0]));
        end
        if (ref_out_clip !== expect_word[147:144]) begin
          fail($sformatf(
               "beat %0d clip %b, expected %b", out_index, ref_out_clip, expect_word[147:144]));
        end
        if (ref_ref_data !== expect_word[183:148] || ref_ref_clip !== expect_word[184]) begin
          fail($sformatf(
               "beat %0d reference %h, expected %h", out_index, ref_ref_data, expect_word[183:148]
               ));
        end
        if (ref_ref_valid !== expect_word[185]) begin
          fail($sformatf("beat %0d reference valid %b", out_index, ref_ref_valid));
        end
        if (ref_out_tag !== expect_word[200:186]) begin
          fail($sformatf(
               "beat %0d tag %h, expected %h", out_index, ref_out_tag, expect_word[200:186]));
        end
        if (cycle != int'(expect_word[232:201]) + COND_LATENCY) begin
          fail($sformatf(
               "beat %0d left at cycle %0d, entered at %0d", out_index, cycle, expect_word[232:201]
               ));
        end
      end
      out_index <= out_index + 1;
    end
    if (rst_n) begin
      if (plain_out_valid !== ref_out_valid || plain_ref_valid !== 1'b0) begin
        fail("build without reference: valid differs");
      end else if (plain_out_valid && (plain_out_data !== ref_out_data ||
                                       plain_out_clip !== ref_out_clip ||
                                       plain_out_tag !== ref_out_tag)) begin
        fail("build without reference: channel output differs");
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors = 0;
    out_index = 0;
    cfg_index = 0;
    parity = 1'b0;
    cycle = -4;
    // Reset falls after time zero so the asynchronous reset sees an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    for (int set = 0; set < 2; set++) begin
      for (int lane = 0; lane < COND_LANES; lane++) begin
        regs_cond_cfg[set][lane] = identity_cfg();
      end
    end
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    while (cycle < in_count + 2 * COND_LATENCY) begin
      @(posedge clk);
      #0.1 cycle++;
      if (cycle > WATCHDOG) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
    if (out_index != out_count) begin
      fail($sformatf("%0d outputs, expected %0d", out_index, out_count));
    end
    if (cfg_index != cfg_count) begin
      fail($sformatf("%0d frame pulses, expected %0d", cfg_index, cfg_count));
    end
    $display("%0d beats compared, %0d frames, %0d errors", out_index, cfg_index, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
