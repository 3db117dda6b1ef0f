// ----------------------------------------------------------------------------
// tb_prim_fifo.sv : FIFO sizes on flops and on RAM
// ----------------------------------------------------------------------------

module tb_prim_fifo;

  localparam int CASES = 7;
  localparam int MAX_CYCLES = 20000;

  logic             clk;
  logic             rst_n;
  logic [CASES-1:0] done;
  int               errors[CASES];
  int               total;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reset asserts after time zero, so its edge reaches every flop
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  tb_prim_fifo_case #(
      .DEPTH(2),
      .WIDTH(8),
      .ALMOST_FULL(0),
      .SALT(0)
  ) fifo_2x8 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_prim_fifo_case #(
      .DEPTH(5),
      .WIDTH(8),
      .ALMOST_FULL(3),
      .SALT(1)
  ) fifo_5x8 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_prim_fifo_case #(
      .DEPTH(16),
      .WIDTH(32),
      .ALMOST_FULL(14),
      .SALT(2)
  ) fifo_16x32 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_prim_fifo_case #(
      .DEPTH(64),
      .WIDTH(64),
      .ALMOST_FULL(62),
      .SALT(3)
  ) fifo_64x64 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_prim_fifo_case #(
      .DEPTH(65),
      .WIDTH(64),
      .ALMOST_FULL(60),
      .SALT(4)
  ) fifo_65x64 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_prim_fifo_case #(
      .DEPTH(256),
      .WIDTH(64),
      .ALMOST_FULL(254),
      .SALT(5)
  ) fifo_256x64 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_prim_fifo_case #(
      .DEPTH(100),
      .WIDTH(48),
      .ALMOST_FULL(90),
      .SALT(6)
  ) fifo_100x48 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[6]),
      .errors(errors[6])
  );

  // ==========================================================================
  // End of test
  // ==========================================================================

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles, done %b", MAX_CYCLES, done);
  end

  initial begin
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total != 0) begin
      $error("TEST FAILED: %0d mismatches", total);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
