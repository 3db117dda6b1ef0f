// ----------------------------------------------------------------------------
// hrs_fifo.sv : synchronous first-word-fall-through FIFO
// ----------------------------------------------------------------------------

module hrs_fifo
  import hrs_macro_pkg::*;
#(
    parameter int DEPTH = 8,
    parameter int WIDTH = 32,
    parameter int ALMOST_FULL = DEPTH - 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       fifo_push,
    input  logic [          WIDTH-1:0] fifo_push_data,
    output logic                       fifo_full,
    output logic                       fifo_almost_full,
    input  logic                       fifo_pop,
    output logic [          WIDTH-1:0] fifo_pop_data,
    output logic                       fifo_empty,
    output logic [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_LIMIT_BITS;

  logic               push_accept;
  logic               pop_accept;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [COUNT_W-1:0] count_next;

  // A pop from an empty FIFO is dropped. A push into a full one is taken
  // only in the cycle of a pop, which frees the slot it writes.
  assign pop_accept  = fifo_pop & ~fifo_empty;
  assign push_accept = fifo_push & (~fifo_full | pop_accept);

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  always_comb begin
    count_next = fifo_count;
    if (push_accept && !pop_accept) begin
      count_next = fifo_count + COUNT_W'(1);
    end else if (pop_accept && !push_accept) begin
      count_next = fifo_count - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count       <= '0;
      fifo_full        <= 1'b0;
      fifo_almost_full <= ALMOST_FULL <= 0;
    end else if (push_accept || pop_accept) begin
      fifo_count       <= count_next;
      fifo_full        <= count_next == COUNT_W'(DEPTH);
      fifo_almost_full <= count_next >= COUNT_W'(ALMOST_FULL);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push_accept) begin
      wr_ptr_q <= wr_ptr_q == PTR_W'(DEPTH - 1) ? '0 : wr_ptr_q + PTR_W'(1);
    end
  end

  generate
    if (USE_FLOPS) begin : g_flops

      // ======================================================================
      // Flop storage
      // ======================================================================

      logic [WIDTH-1:0] mem      [DEPTH];
      logic [PTR_W-1:0] rd_ptr_q;

      always_ff @(posedge clk) begin
        if (push_accept) begin
          mem[wr_ptr_q] <= fifo_push_data;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_ptr_q <= '0;
        end else if (pop_accept) begin
          rd_ptr_q <= rd_ptr_q == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_q + PTR_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_empty <= 1'b1;
        end else if (push_accept || pop_accept) begin
          fifo_empty <= count_next == '0;
        end
      end

      assign fifo_pop_data = mem[rd_ptr_q];

    end else begin : g_ram

      // ======================================================================
      // RAM storage
      // ======================================================================

      logic [  PTR_W-1:0] rd_ptr_q;
      logic [COUNT_W-1:0] ram_level_q;
      logic               ram_read;
      logic               ram_read_q;
      logic [  WIDTH-1:0] ram_rd_data;
      logic [        1:0] out_count_q;
      logic [        1:0] out_reserved;
      logic [  WIDTH-1:0] out_head_q;
      logic [  WIDTH-1:0] out_tail_q;

      hrs_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) ram (
          .clk        (clk),
          .ram_wr_en  (push_accept),
          .ram_wr_addr(wr_ptr_q),
          .ram_wr_data(fifo_push_data),
          .ram_rd_en  (ram_read),
          .ram_rd_addr(rd_ptr_q),
          .ram_rd_data(ram_rd_data)
      );

      // Prefetch into the output stage
      // A read is issued only when its word has a free output entry on
      // arrival, counting the word still in flight.
      assign out_reserved = out_count_q + {1'b0, ram_read_q};
      assign ram_read = ram_level_q != '0 && (out_reserved < 2'd2 || pop_accept);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_level_q <= '0;
        end else if (push_accept && !ram_read) begin
          ram_level_q <= ram_level_q + COUNT_W'(1);
        end else if (ram_read && !push_accept) begin
          ram_level_q <= ram_level_q - COUNT_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_ptr_q   <= '0;
          ram_read_q <= 1'b0;
        end else begin
          ram_read_q <= ram_read;
          if (ram_read) begin
            rd_ptr_q <= rd_ptr_q == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_q + PTR_W'(1);
          end
        end
      end

      // Output stage, two entries
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_count_q <= '0;
        end else if (ram_read_q && !pop_accept) begin
          out_count_q <= out_count_q + 2'd1;
        end else if (pop_accept && !ram_read_q) begin
          out_count_q <= out_count_q - 2'd1;
        end
      end

      always_ff @(posedge clk) begin
        if (ram_read_q && (out_count_q == 2'd0 || pop_accept)) begin
          out_head_q <= ram_rd_data;
        end else if (pop_accept && out_count_q == 2'd2) begin
          out_head_q <= out_tail_q;
        end
      end

      always_ff @(posedge clk) begin
        if (ram_read_q && out_count_q != 2'd0 && !pop_accept) begin
          out_tail_q <= ram_rd_data;
        end
      end

      assign fifo_empty = out_count_q == 2'd0;
      assign fifo_pop_data = out_head_q;

    end
  endgenerate

endmodule
