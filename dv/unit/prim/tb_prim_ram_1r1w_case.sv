// ----------------------------------------------------------------------------
// tb_prim_ram_1r1w_case.sv : random test of one hrs_ram_1r1w shape
// ----------------------------------------------------------------------------

module tb_prim_ram_1r1w_case #(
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

  logic              ram_wr_en;
  logic [ADDR_W-1:0] ram_wr_addr;
  logic [ WIDTH-1:0] ram_wr_data;
  logic              ram_rd_en;
  logic [ADDR_W-1:0] ram_rd_addr;
  logic [ WIDTH-1:0] ram_rd_data;

  logic [ WIDTH-1:0] model       [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                have_read;
  int                seed;

  hrs_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk        (clk),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic check_output();
    if (have_read && ram_rd_data !== expected) begin
      errors++;
      if (errors <= 5) begin
        $error("%m: read data %h, expected %h", ram_rd_data, expected);
      end
    end
  endtask

  initial begin
    errors = 0;
    done = 1'b0;
    have_read = 1'b0;
    ram_wr_en = 1'b0;
    ram_rd_en = 1'b0;
    ram_wr_addr = '0;
    ram_rd_addr = '0;
    ram_wr_data = '0;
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
      ram_wr_en = 1'b1;
      ram_wr_addr = ADDR_W'(address);
      ram_wr_data = random_word();
      model[address] = ram_wr_data;
    end

    // Random traffic, often on one address to hit read during write
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      check_output();
      ram_wr_en = $urandom_range(0, 1);
      ram_rd_en = $urandom_range(0, 3) != 0;
      ram_wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      ram_rd_addr = $urandom_range(0, 3) == 0 ? ram_wr_addr : ADDR_W'($urandom_range(0, DEPTH - 1));
      ram_wr_data = random_word();
      if (ram_rd_en) begin
        expected  = model[ram_rd_addr];
        have_read = 1'b1;
      end
      if (ram_wr_en) begin
        model[ram_wr_addr] = ram_wr_data;
      end
    end

    @(negedge clk);
    check_output();
    ram_wr_en = 1'b0;
    ram_rd_en = 1'b0;
    repeat (2) @(negedge clk);
    check_output();
    done = 1'b1;
  end

endmodule
