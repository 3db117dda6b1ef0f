// ----------------------------------------------------------------------------
// tb_prim_ram_sp_case.sv : random test of one hrs_ram_sp shape
// ----------------------------------------------------------------------------

module tb_prim_ram_sp_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int EXPECT_SHAPE = -1,
    parameter int SALT = 0,
    parameter int OPS = 2000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;
  logic [ WIDTH-1:0] ram_rdata;

  logic [ WIDTH-1:0] model     [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                have_read;
  int                seed;
  int                kind;

  hrs_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Output check, every cycle after the first read
  task automatic check_output();
    if (have_read && ram_rdata !== expected) begin
      errors++;
      if (errors <= 5) begin
        $error("%m: read data %h, expected %h", ram_rdata, expected);
      end
    end
  endtask

  initial begin
    errors = 0;
    done = 1'b0;
    have_read = 1'b0;
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed ^ SALT));
    end

    // Tiling picked
    if (dut.USE_FLOPS != (EXPECT_SHAPE < 0) || (EXPECT_SHAPE >= 0 && dut.SHAPE != EXPECT_SHAPE))
    begin
      errors++;
      $error("%m: %0d x %0d picked shape %0d, expected %0d", DEPTH, WIDTH, dut.SHAPE, EXPECT_SHAPE);
    end

    // Fill every word
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      check_output();
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = ADDR_W'(address);
      ram_wdata = random_word();
      model[address] = ram_wdata;
    end

    // Random reads, writes and idle cycles
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      check_output();
      kind = $urandom_range(0, 9);
      ram_en = kind < 8;
      ram_we = kind < 3;
      ram_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      ram_wdata = random_word();
      if (ram_en && ram_we) begin
        model[ram_addr] = ram_wdata;
      end else if (ram_en) begin
        expected  = model[ram_addr];
        have_read = 1'b1;
      end
    end

    @(negedge clk);
    check_output();
    ram_en = 1'b0;
    repeat (2) @(negedge clk);
    check_output();
    done = 1'b1;
  end

endmodule
