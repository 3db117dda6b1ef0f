// ----------------------------------------------------------------------------
// tb_ref_extract.sv : reference extractor against the model
// ----------------------------------------------------------------------------

module tb_ref_extract;
  import hrs_pkg::*;

  localparam int MAX_CYCLES = 200000;
  localparam int DRAIN_CYCLES = 64;

  logic                           clk;
  logic                           rst_n;
  logic                           ref_in_valid;
  hrs_cond_sample_t               ref_in_sample;
  logic                           ref_in_clip;
  hrs_beat_tag_t                  ref_in_tag;
  logic                           ref_in_open;
  logic                           ref_in_close;
  hrs_profile_t                   ref_in_profile;
  logic                           ref_out_valid;
  logic             [INDEX_W-1:0] ref_out_index;
  logic signed      [       31:0] ref_out_residual;
  logic                           ref_out_implausible;
  logic                           ref_out_done;
  logic             [       15:0] ref_out_jumps;
  logic                           ref_out_early_valid;
  logic             [INDEX_W-1:0] ref_out_early_index;
  logic                           ref_out_early_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrs_ref_extract dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ref_in_valid       (ref_in_valid),
      .ref_in_sample      (ref_in_sample),
      .ref_in_clip        (ref_in_clip),
      .ref_in_tag         (ref_in_tag),
      .ref_in_open        (ref_in_open),
      .ref_in_close       (ref_in_close),
      .ref_in_profile     (ref_in_profile),
      .ref_out_valid      (ref_out_valid),
      .ref_out_index      (ref_out_index),
      .ref_out_residual   (ref_out_residual),
      .ref_out_implausible(ref_out_implausible),
      .ref_out_done       (ref_out_done),
      .ref_out_jumps      (ref_out_jumps),
      .ref_out_early_valid(ref_out_early_valid),
      .ref_out_early_index(ref_out_early_index),
      .ref_out_early_done (ref_out_early_done)
  );

  // ==========================================================================
  // Expected records
  // ==========================================================================

  typedef struct {
    bit     done;
    int     index;
    longint residual;
    int     implausible;
    longint low;
    longint high;
  } record_t;

  record_t expected[$];
  int      errors;
  int      checked;
  string   folder;

  task automatic load_expected(input string path);
    int      fd;
    int      got;
    string   kind;
    record_t rec;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(fd, "%s", kind);
      if (got != 1) break;
      rec = '{default: 0};
      if (kind == "S") begin
        got = $fscanf(fd, "%d %d %d %d %d", rec.index, rec.residual, rec.implausible, rec.low,
                      rec.high);
        if (got != 5) $fatal(1, "bad sample record in %s", path);
      end else if (kind == "D") begin
        rec.done = 1'b1;
        got = $fscanf(fd, "%d", rec.residual);
        if (got != 1) $fatal(1, "bad done record in %s", path);
      end else begin
        $fatal(1, "unknown record %s in %s", kind, path);
      end
      expected.push_back(rec);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Output check
  // ==========================================================================

  task automatic check_sample();
    record_t rec;
    if (expected.size() == 0 || expected[0].done) begin
      $error("unexpected sample %0d", ref_out_index);
      errors++;
      return;
    end
    rec = expected.pop_front();
    checked++;
    if (ref_out_index != INDEX_W'(rec.index) || longint'(ref_out_residual) != rec.residual
        || ref_out_implausible != rec.implausible[0]) begin
      if (errors < 20) begin
        $error("sample %0d: residual %0d implausible %0d, expected %0d %0d %0d", checked,
               ref_out_residual, ref_out_implausible, rec.index, rec.residual, rec.implausible);
      end
      errors++;
    end
    if (longint'(ref_out_residual) < rec.low || longint'(ref_out_residual) > rec.high) begin
      $error("sample %0d: residual %0d outside %0d to %0d", rec.index, ref_out_residual, rec.low,
             rec.high);
      errors++;
    end
  endtask

  task automatic check_done();
    record_t rec;
    if (expected.size() == 0 || !expected[0].done) begin
      $error("unexpected chirp end, jumps %0d", ref_out_jumps);
      errors++;
      return;
    end
    rec = expected.pop_front();
    if (longint'(ref_out_jumps) != rec.residual) begin
      $error("chirp end: jumps %0d, expected %0d", ref_out_jumps, rec.residual);
      errors++;
    end
  endtask

  // The clock can start high from a random state, so its first fall comes
  // at time 0 while the outputs still hold that state. The check waits for
  // the end of the first reset.
  bit reset_done = 1'b0;

  always @(negedge clk) begin
    if (reset_done && rst_n) begin
      if (ref_out_valid) check_sample();
      if (ref_out_done) check_done();
    end
  end

  // ==========================================================================
  // Early outputs
  // ==========================================================================

  // The early valid, index and done must be the registered outputs of the
  // next cycle. A reset between the two samples restarts the comparison.
  bit                 early_held = 1'b0;
  logic               early_valid_q;
  logic [INDEX_W-1:0] early_index_q;
  logic               early_done_q;

  always @(negedge clk) begin
    if (reset_done && rst_n) begin
      if (early_held && (ref_out_valid !== early_valid_q || ref_out_done !== early_done_q ||
                         (early_valid_q && ref_out_index !== early_index_q))) begin
        if (errors < 20) begin
          $error("early outputs valid %0b index %0d done %0b, next cycle %0b %0d %0b",
                 early_valid_q, early_index_q, early_done_q, ref_out_valid, ref_out_index,
                 ref_out_done);
        end
        errors++;
      end
      early_valid_q = ref_out_early_valid;
      early_index_q = ref_out_early_index;
      early_done_q  = ref_out_early_done;
      early_held    = 1'b1;
    end else begin
      early_held = 1'b0;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int fd;
    int got;
    int valid;
    int ref_valid;
    int index;
    int sample_i;
    int sample_q;
    int clip;
    int open;
    int close;
    longint step;
    int plaus;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("case=%s", folder)) $fatal(1, "no +case=folder");
    errors  = 0;
    checked = 0;
    load_expected({folder, "/expect.txt"});

    ref_in_valid = 1'b0;
    ref_in_sample = '0;
    ref_in_clip = 1'b0;
    ref_in_tag = '0;
    ref_in_open = 1'b0;
    ref_in_close = 1'b0;
    ref_in_profile = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    reset_done = 1'b1;
    repeat (2) @(negedge clk);

    fd = $fopen({folder, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open stimulus in %s", folder);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          valid,
          ref_valid,
          index,
          sample_i,
          sample_q,
          clip,
          open,
          close,
          step,
          plaus
      );
      if (got != 10) break;
      ref_in_valid = valid[0];
      ref_in_tag.ref_valid = ref_valid[0];
      ref_in_tag.index = INDEX_W'(index);
      ref_in_sample.i = W_COND'(sample_i);
      ref_in_sample.q = W_COND'(sample_q);
      ref_in_clip = clip[0];
      ref_in_open = open[0];
      ref_in_close = close[0];
      if (open != 0) begin
        ref_in_profile.ref_step = 32'(step);
        ref_in_profile.plaus_limit = 8'(plaus);
      end
      @(negedge clk);
    end
    $fclose(fd);
    ref_in_valid = 1'b0;
    ref_in_open  = 1'b0;
    ref_in_close = 1'b0;
    repeat (DRAIN_CYCLES) @(negedge clk);

    if (expected.size() != 0) begin
      $error("%0d expected records never came", expected.size());
      errors++;
    end
    $display("checked %0d samples, %0d errors", checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

endmodule
