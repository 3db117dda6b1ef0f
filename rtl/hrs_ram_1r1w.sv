// ----------------------------------------------------------------------------
// hrs_ram_1r1w.sv : one read and one write port RAM
// ----------------------------------------------------------------------------

module hrs_ram_1r1w
  import hrs_macro_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ram_wr_en,
    input  logic [$clog2(DEPTH)-1:0] ram_wr_addr,
    input  logic [        WIDTH-1:0] ram_wr_data,
    input  logic                     ram_rd_en,
    input  logic [$clog2(DEPTH)-1:0] ram_rd_addr,
    output logic [        WIDTH-1:0] ram_rd_data
);

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_LIMIT_BITS;
  localparam int SHAPE = rf_best_shape(DEPTH, WIDTH);

  generate
    if (USE_FLOPS) begin : g_flops

      // ======================================================================
      // Flop array
      // ======================================================================

      logic [WIDTH-1:0] mem[DEPTH];

      always_ff @(posedge clk) begin
        if (ram_wr_en) begin
          mem[ram_wr_addr] <= ram_wr_data;
        end
      end

      always_ff @(posedge clk) begin
        if (ram_rd_en) begin
          ram_rd_data <= mem[ram_rd_addr];
        end
      end

    end else if (SHAPE < 0) begin : g_no_fit

      $error(
          "hrs_ram_1r1w: no register file tiling of %0d x %0d within %0d rows",
          DEPTH,
          WIDTH,
          RF_MAX_ROWS
      );

    end else begin : g_macros

      // ======================================================================
      // Register file tiling
      // ======================================================================

      localparam int TILE_DEPTH = rf_depth(SHAPE);
      localparam int TILE_WIDTH = rf_width(SHAPE);
      localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam int ROWS = tiles(DEPTH, TILE_DEPTH);
      localparam int COLS = tiles(WIDTH, TILE_WIDTH);
      localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
      localparam int WIDE_ADDR_W = TILE_ADDR_W + ROW_W;
      localparam int WIDE_W = COLS * TILE_WIDTH;

      logic [WIDE_ADDR_W-1:0] wide_wr_addr;
      logic [WIDE_ADDR_W-1:0] wide_rd_addr;
      logic [      ROW_W-1:0] wr_row;
      logic [      ROW_W-1:0] rd_row;
      logic [     WIDE_W-1:0] wide_wr_data;
      logic [     WIDE_W-1:0] row_rd_data    [ROWS];
      logic [      ROW_W-1:0] read_row_q;
      logic                   read_q;
      logic [      WIDTH-1:0] hold_rd_data_q;

      // Address split
      assign wide_wr_addr = WIDE_ADDR_W'(ram_wr_addr);
      assign wide_rd_addr = WIDE_ADDR_W'(ram_rd_addr);
      assign wr_row = wide_wr_addr[WIDE_ADDR_W-1:TILE_ADDR_W];
      assign rd_row = wide_rd_addr[WIDE_ADDR_W-1:TILE_ADDR_W];
      assign wide_wr_data = WIDE_W'(ram_wr_data);

      for (genvar r = 0; r < ROWS; r++) begin : g_row
        for (genvar c = 0; c < COLS; c++) begin : g_col
          hrs_macro_rf #(
              .SHAPE(SHAPE)
          ) tile (
              .clk          (clk),
              .macro_rd_en  (ram_rd_en && rd_row == ROW_W'(r)),
              .macro_rd_addr(wide_rd_addr[TILE_ADDR_W-1:0]),
              .macro_rd_data(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .macro_wr_en  (ram_wr_en && wr_row == ROW_W'(r)),
              .macro_wr_addr(wide_wr_addr[TILE_ADDR_W-1:0]),
              .macro_wr_data(wide_wr_data[c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // Read tracking
      // These flops have no reset because the port has none. The read data
      // is undefined until the first read, as for the flop array.
      always_ff @(posedge clk) begin
        read_q <= ram_rd_en;
      end

      always_ff @(posedge clk) begin
        if (ram_rd_en) begin
          read_row_q <= rd_row;
        end
      end

      // Output hold
      // The register file output is unknown after a cycle without a read,
      // so the last read word is kept in flops.
      always_ff @(posedge clk) begin
        if (read_q) begin
          hold_rd_data_q <= ram_rd_data;
        end
      end

      assign ram_rd_data = read_q ? row_rd_data[read_row_q][WIDTH-1:0] : hold_rd_data_q;

    end
  endgenerate

endmodule
