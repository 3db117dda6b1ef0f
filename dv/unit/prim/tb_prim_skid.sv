// ----------------------------------------------------------------------------
// tb_prim_skid.sv : skid buffer stalls and reset synchronizer
// ----------------------------------------------------------------------------

module tb_prim_skid;

  localparam int WIDTH = 24;
  localparam int WORDS = 5000;
  localparam int MAX_CYCLES = 40000;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic             rst_async_n;
  logic             rst_sync_n;
  logic             in_ready_at_edge;

  logic [WIDTH-1:0] expected         [$];
  int               sent;
  int               received;
  int               errors;
  int               seed;
  int               valid_percent;
  int               ready_percent;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrs_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  hrs_reset_sync reset_sync (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_sync_n (rst_sync_n)
  );

  task automatic fail(input string text);
    errors++;
    if (errors <= 5) begin
      $error("%m: %s", text);
    end
  endtask

  // ==========================================================================
  // Handshake monitor
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      expected.push_back(in_data);
      sent++;
    end
    if (rst_n && out_valid && out_ready) begin
      if (expected.size() == 0) begin
        fail("word out with none in");
      end else if (out_data !== expected[0]) begin
        fail($sformatf("word %0d is %h, expected %h", received, out_data, expected[0]));
        void'(expected.pop_front());
      end else begin
        void'(expected.pop_front());
      end
      received++;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Producer holds its word until it is taken
  initial begin
    errors = 0;
    sent = 0;
    received = 0;
    rst_n = 1'b1;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    // Reset asserts after time zero, so its edge reaches every flop
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (in_ready || out_valid) begin
      fail("in_ready or out_valid high in reset");
    end
    rst_n = 1'b1;

    for (int cycle = 0; sent < WORDS; cycle++) begin
      if (cycle % 300 == 0) begin
        valid_percent = $urandom_range(20, 100);
        ready_percent = $urandom_range(20, 100);
      end
      @(negedge clk);
      if (!in_valid || in_ready_at_edge) begin
        in_valid = $urandom_range(1, 100) <= valid_percent;
        in_data  = WIDTH'($urandom());
      end
      out_ready = $urandom_range(1, 100) <= ready_percent;
    end

    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (4) @(negedge clk);
    if (received != sent) begin
      fail($sformatf("%0d words in, %0d out", sent, received));
    end
  end

  // in_ready as sampled at the last rising edge
  always @(posedge clk) begin
    in_ready_at_edge <= in_ready;
  end

  // ==========================================================================
  // Reset synchronizer
  // ==========================================================================

  initial begin
    rst_async_n = 1'b1;
    #1 rst_async_n = 1'b0;
    repeat (3) @(negedge clk);
    if (rst_sync_n !== 1'b0) begin
      fail("synchronized reset not asserted");
    end

    // Release after two rising edges
    rst_async_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b0) begin
      fail("synchronized reset released after one edge");
    end
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b1) begin
      fail("synchronized reset not released after two edges");
    end

    // Assert without a clock edge
    @(negedge clk);
    #2;
    rst_async_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0) begin
      fail("synchronized reset did not assert at once");
    end
    @(negedge clk);
    rst_async_n = 1'b1;
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles, %0d words out", MAX_CYCLES, received);
  end

  initial begin
    wait (sent >= WORDS && received == sent && expected.size() == 0);
    repeat (5) @(negedge clk);
    if (errors != 0) begin
      $error("TEST FAILED: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
