// ----------------------------------------------------------------------------
// hrs_ram_sp.sv : one-port RAM, flops or tiled macros
// ----------------------------------------------------------------------------

module hrs_ram_sp
  import hrs_macro_pkg::*;
#(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ram_en,
    input  logic                     ram_we,
    input  logic [$clog2(DEPTH)-1:0] ram_addr,
    input  logic [        WIDTH-1:0] ram_wdata,
    output logic [        WIDTH-1:0] ram_rdata
);

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_LIMIT_BITS;
  localparam int SHAPE = sp_best_shape(DEPTH, WIDTH);

  logic ram_read;

  assign ram_read = ram_en & ~ram_we;

  generate
    if (USE_FLOPS) begin : g_flops

      // ======================================================================
      // Flop array
      // ======================================================================

      logic [WIDTH-1:0] mem[DEPTH];

      always_ff @(posedge clk) begin
        if (ram_en && ram_we) begin
          mem[ram_addr] <= ram_wdata;
        end
      end

      always_ff @(posedge clk) begin
        if (ram_read) begin
          ram_rdata <= mem[ram_addr];
        end
      end

    end else if (SHAPE < 0) begin : g_no_fit

      $error("hrs_ram_sp: no macro tiling of %0d x %0d within %0d rows", DEPTH, WIDTH, SP_MAX_ROWS);

    end else begin : g_macros

      // ======================================================================
      // Macro tiling
      // ======================================================================

      localparam int TILE_DEPTH = sp_depth(SHAPE);
      localparam int TILE_WIDTH = sp_width(SHAPE);
      localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam int ROWS = tiles(DEPTH, TILE_DEPTH);
      localparam int COLS = tiles(WIDTH, TILE_WIDTH);
      localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
      localparam int WIDE_ADDR_W = TILE_ADDR_W + ROW_W;
      localparam int WIDE_W = COLS * TILE_WIDTH;

      logic [WIDE_ADDR_W-1:0] wide_addr;
      logic [TILE_ADDR_W-1:0] tile_addr;
      logic [      ROW_W-1:0] row;
      logic [     WIDE_W-1:0] wide_wdata;
      logic [     WIDE_W-1:0] row_rdata    [ROWS];
      // A single row never reads the row index
      /* verilator lint_off UNUSEDSIGNAL */
      logic [      ROW_W-1:0] read_row_q;
      /* verilator lint_on UNUSEDSIGNAL */
      logic                   read_q;
      logic [      WIDTH-1:0] hold_rdata_q;

      // Address split
      assign wide_addr = WIDE_ADDR_W'(ram_addr);
      assign tile_addr = wide_addr[TILE_ADDR_W-1:0];
      assign row = wide_addr[WIDE_ADDR_W-1:TILE_ADDR_W];
      assign wide_wdata = WIDE_W'(ram_wdata);

      for (genvar r = 0; r < ROWS; r++) begin : g_row
        for (genvar c = 0; c < COLS; c++) begin : g_col
          hrs_macro_sp #(
              .SHAPE(SHAPE)
          ) tile (
              .clk        (clk),
              .macro_ce   (ram_en && row == ROW_W'(r)),
              .macro_we   (ram_we),
              .macro_addr (tile_addr),
              .macro_wdata(wide_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .macro_rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // Read tracking
      // These flops have no reset because the port has none. The read data
      // is undefined until the first read, as for the flop array.
      always_ff @(posedge clk) begin
        read_q <= ram_read;
      end

      always_ff @(posedge clk) begin
        if (ram_read) begin
          read_row_q <= row;
        end
      end

      // Output hold
      // A macro output changes on a write and is unknown after an idle
      // cycle, so the last read word is kept in flops.
      always_ff @(posedge clk) begin
        if (read_q) begin
          hold_rdata_q <= ram_rdata;
        end
      end

      // Row select
      // Tile columns round the width up, so the top bits are never read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [WIDE_W-1:0] read_row_data;
      /* verilator lint_on UNUSEDSIGNAL */

      if (ROWS == 1) begin : g_one_row
        assign read_row_data = row_rdata[0];
      end else begin : g_rows
        assign read_row_data = row_rdata[read_row_q];
      end

      assign ram_rdata = read_q ? read_row_data[WIDTH-1:0] : hold_rdata_q;

    end
  endgenerate

endmodule
