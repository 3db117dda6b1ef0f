// ----------------------------------------------------------------------------
// tb_prim_ram.sv : every RAM wrapper tiling returns what was written
// ----------------------------------------------------------------------------

module tb_prim_ram;

  localparam int CASES = 23;
  localparam int MAX_CYCLES = 20000;

  logic             clk;
  logic [CASES-1:0] done;
  int               errors[CASES];
  int               total;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // One-port cases, by expected shape
  // ==========================================================================

  tb_prim_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(32),
      .EXPECT_SHAPE(-1),
      .SALT(0)
  ) sp_64x32 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(100),
      .WIDTH(40),
      .EXPECT_SHAPE(-1),
      .SALT(1)
  ) sp_100x40 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(2048),
      .WIDTH(35),
      .EXPECT_SHAPE(0),
      .SALT(2)
  ) sp_2048x35 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(4096),
      .WIDTH(39),
      .EXPECT_SHAPE(0),
      .SALT(3)
  ) sp_4096x39 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(256),
      .WIDTH(29),
      .EXPECT_SHAPE(2),
      .SALT(4)
  ) sp_256x29 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(768),
      .WIDTH(32),
      .EXPECT_SHAPE(2),
      .SALT(5)
  ) sp_768x32 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(256),
      .WIDTH(33),
      .EXPECT_SHAPE(3),
      .SALT(6)
  ) sp_256x33 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(128),
      .WIDTH(64),
      .EXPECT_SHAPE(4),
      .SALT(7)
  ) sp_128x64 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(81),
      .EXPECT_SHAPE(6),
      .SALT(8)
  ) sp_64x81 (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(67),
      .EXPECT_SHAPE(7),
      .SALT(9)
  ) sp_64x67 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(111),
      .EXPECT_SHAPE(8),
      .SALT(10)
  ) sp_64x111 (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(512),
      .WIDTH(9),
      .EXPECT_SHAPE(11),
      .SALT(11)
  ) sp_512x9 (
      .clk   (clk),
      .done  (done[11]),
      .errors(errors[11])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(3000),
      .WIDTH(8),
      .EXPECT_SHAPE(11),
      .SALT(12)
  ) sp_3000x8 (
      .clk   (clk),
      .done  (done[12]),
      .errors(errors[12])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(16),
      .WIDTH(257),
      .EXPECT_SHAPE(12),
      .SALT(13)
  ) sp_16x257 (
      .clk   (clk),
      .done  (done[13]),
      .errors(errors[13])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(76),
      .EXPECT_SHAPE(13),
      .SALT(14)
  ) sp_64x76 (
      .clk   (clk),
      .done  (done[14]),
      .errors(errors[14])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(600),
      .WIDTH(40),
      .EXPECT_SHAPE(13),
      .SALT(15)
  ) sp_600x40 (
      .clk   (clk),
      .done  (done[15]),
      .errors(errors[15])
  );

  tb_prim_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(65),
      .EXPECT_SHAPE(14),
      .SALT(16)
  ) sp_64x65 (
      .clk   (clk),
      .done  (done[16]),
      .errors(errors[16])
  );

  // ==========================================================================
  // 1R1W cases, by expected shape
  // ==========================================================================

  tb_prim_ram_1r1w_case #(
      .DEPTH(16),
      .WIDTH(64),
      .EXPECT_SHAPE(-1),
      .SALT(17)
  ) rf_16x64 (
      .clk   (clk),
      .done  (done[17]),
      .errors(errors[17])
  );

  tb_prim_ram_1r1w_case #(
      .DEPTH(60),
      .WIDTH(60),
      .EXPECT_SHAPE(-1),
      .SALT(18)
  ) rf_60x60 (
      .clk   (clk),
      .done  (done[18]),
      .errors(errors[18])
  );

  tb_prim_ram_1r1w_case #(
      .DEPTH(65),
      .WIDTH(64),
      .EXPECT_SHAPE(0),
      .SALT(19)
  ) rf_65x64 (
      .clk   (clk),
      .done  (done[19]),
      .errors(errors[19])
  );

  tb_prim_ram_1r1w_case #(
      .DEPTH(300),
      .WIDTH(70),
      .EXPECT_SHAPE(0),
      .SALT(20)
  ) rf_300x70 (
      .clk   (clk),
      .done  (done[20]),
      .errors(errors[20])
  );

  tb_prim_ram_1r1w_case #(
      .DEPTH(33),
      .WIDTH(125),
      .EXPECT_SHAPE(1),
      .SALT(21)
  ) rf_33x125 (
      .clk   (clk),
      .done  (done[21]),
      .errors(errors[21])
  );

  tb_prim_ram_1r1w_case #(
      .DEPTH(14),
      .WIDTH(293),
      .EXPECT_SHAPE(2),
      .SALT(22)
  ) rf_14x293 (
      .clk   (clk),
      .done  (done[22]),
      .errors(errors[22])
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
