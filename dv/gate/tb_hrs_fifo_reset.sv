// ----------------------------------------------------------------------------
// tb_hrs_fifo_reset.sv : FIFO netlist leaves reset with known controls
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_hrs_fifo_reset;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam realtime PERIOD = 3.125;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 4;
  localparam int WIDTH = 32;
  localparam int COUNT_WIDTH = 4;

  // ==========================================================================
  // Clock and design
  // ==========================================================================

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   fifo_push;
  logic [      WIDTH-1:0] fifo_push_data;
  logic                   fifo_pop;
  wire                    fifo_full;
  wire                    fifo_almost_full;
  wire  [      WIDTH-1:0] fifo_pop_data;
  wire                    fifo_empty;
  wire  [COUNT_WIDTH-1:0] fifo_count;

  always #(PERIOD / 2) clk = ~clk;

  hrs_fifo dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (fifo_push),
      .fifo_push_data  (fifo_push_data),
      .fifo_full       (fifo_full),
      .fifo_almost_full(fifo_almost_full),
      .fifo_pop        (fifo_pop),
      .fifo_pop_data   (fifo_pop_data),
      .fifo_empty      (fifo_empty),
      .fifo_count      (fifo_count)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int errors = 0;

  // The data output is left out: it holds whatever the storage held
  task automatic check_controls(input string when);
    if ($isunknown({fifo_full, fifo_almost_full, fifo_empty, fifo_count})) begin
      $error("%s: unknown control output, full %b almost_full %b empty %b count %b", when,
             fifo_full, fifo_almost_full, fifo_empty, fifo_count);
      errors++;
    end
  endtask

  task automatic check_value(input string when, input logic empty, input int count);
    if (fifo_empty !== empty || fifo_count !== COUNT_WIDTH'(count)) begin
      $error("%s: empty %b count %0d, expected empty %b count %0d", when, fifo_empty, fifo_count,
             empty, count);
      errors++;
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Every register starts unknown. The inputs are idle and known, as the
  // neighbouring units hold them in reset, but the push data is left unknown.
  initial begin
    rst_n          = 1'b0;
    fifo_push      = 1'b0;
    fifo_pop       = 1'b0;
    fifo_push_data = 'x;

    repeat (RESET_CYCLES) @(posedge clk);
    #(PERIOD / 4) check_controls("in reset");
    check_value("in reset", 1'b1, 0);

    @(negedge clk) rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      #(PERIOD / 4) check_controls("after reset");
    end
    check_value("after reset", 1'b1, 0);

    // One word in and out
    @(negedge clk) begin
      fifo_push      = 1'b1;
      fifo_push_data = WIDTH'(32'h5a5a_0001);
    end
    @(negedge clk) begin
      fifo_push      = 1'b0;
      fifo_push_data = 'x;
    end
    check_controls("after a push");
    check_value("after a push", 1'b0, 1);
    @(negedge clk) fifo_pop = 1'b1;
    @(negedge clk) fifo_pop = 1'b0;
    check_controls("after a pop");
    check_value("after a pop", 1'b1, 0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
