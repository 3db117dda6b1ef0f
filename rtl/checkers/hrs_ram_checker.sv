// ----------------------------------------------------------------------------
// hrs_ram_checker.sv : RAM wrapper access assertions
// ----------------------------------------------------------------------------

module hrs_ram_checker #(
    parameter int DEPTH = 1024,
    parameter bit ONE_PORT = 1'b1
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  localparam int ADDR_W = $clog2(DEPTH);

  // Known controls
  enables_known_a :
  assert property (@(posedge clk) !$isunknown({wr_en, rd_en}))
  else $error("%m: unknown RAM enable");

  // One access a cycle on a one-port RAM
  if (ONE_PORT) begin : g_one_port
    one_access_a :
    assert property (@(posedge clk) !(wr_en && rd_en))
    else $error("%m: read and write in one cycle");
  end

  // Address range, only where the depth is not a power of two
  // The first edge of the simulation is not checked. A reset synchronizer
  // that starts at zero gives the controller flops no reset edge, so they
  // drive the RAM from their start values until that edge clears them.
  if (DEPTH < (1 << ADDR_W)) begin : g_range
    logic clocked = 1'b0;

    always @(posedge clk) clocked <= 1'b1;

    wr_addr_range_a :
    assert property (@(posedge clk) clocked && wr_en |-> wr_addr <= ADDR_W'(DEPTH - 1))
    else $error("%m: write address %0d outside depth %0d", wr_addr, DEPTH);

    rd_addr_range_a :
    assert property (@(posedge clk) clocked && rd_en |-> rd_addr <= ADDR_W'(DEPTH - 1))
    else $error("%m: read address %0d outside depth %0d", rd_addr, DEPTH);
  end

  // Known addresses
  wr_addr_known_a :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("%m: unknown write address");

  rd_addr_known_a :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("%m: unknown read address");

endmodule

bind hrs_ram_sp hrs_ram_checker #(
    .DEPTH   (DEPTH),
    .ONE_PORT(1'b1)
) ram_checker (
    .clk    (clk),
    .wr_en  (ram_en && ram_we),
    .wr_addr(ram_addr),
    .rd_en  (ram_en && !ram_we),
    .rd_addr(ram_addr)
);

bind hrs_ram_1r1w hrs_ram_checker #(
    .DEPTH   (DEPTH),
    .ONE_PORT(1'b0)
) ram_checker (
    .clk    (clk),
    .wr_en  (ram_wr_en),
    .wr_addr(ram_wr_addr),
    .rd_en  (ram_rd_en),
    .rd_addr(ram_rd_addr)
);
