// ----------------------------------------------------------------------------
// hrs_dma_lane_checker.sv : burst cutting assertions of one DMA lane
// ----------------------------------------------------------------------------

module hrs_dma_lane_checker
  import hrs_pkg::*;
#(
    parameter int FRAME_W = 3,
    parameter int BURST_W = 46
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   lane_valid_s5,
    input logic                   lane_first_s5,
    input logic                   lane_last_s5,
    input logic                   beat_push,
    input logic [AXI_ADDR_W-6:0]  beat_addr,
    input logic                   burst_close,
    input logic [    BURST_W-1:0] burst_data,
    input logic                   lane_burst_empty,
    input logic [    BURST_W-1:0] lane_burst_data
);

  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [3:0]             len;
    logic [FRAME_W-1:0]     frame_index;
    logic [11:0]            chirp;
  } burst_t;

  burst_t                 burst;
  burst_t                 head;
  logic                   in_block_q;
  int                     staged;
  logic [BEAT_ADDR_W-1:0] start_q;
  logic [BEAT_ADDR_W-1:0] start;

  assign burst = burst_t'(burst_data);
  assign head  = burst_t'(lane_burst_data);
  assign start = staged == 0 ? beat_addr : start_q;

  // Frame and chirp of a burst travel beside it and are not checked here
  logic unused_ok;
  assign unused_ok = ^{burst.frame_index, burst.chirp, head.addr[BEAT_ADDR_W-1:7],
                       head.frame_index, head.chirp};

  // Beats staged since the last burst closed, and the address of the first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
      staged     <= 0;
      start_q    <= '0;
    end else begin
      if (lane_valid_s5) begin
        in_block_q <= !lane_last_s5;
      end
      if (beat_push) begin
        staged  <= burst_close ? 0 : staged + 1;
        start_q <= start;
      end
    end
  end

  // The block rule the proofs assume: first comes only between blocks
  first_between_blocks_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s5 && lane_first_s5 |-> !in_block_q)
  else $error("%m: block starts inside a block");

  close_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n) burst_close |-> beat_push)
  else $error("%m: burst closed without a beat");

  close_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_push && lane_last_s5 |-> burst_close)
  else $error("%m: burst left open at the end of a block");

  burst_len_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> staged <= 15)
  else $error("%m: beat %0d of one burst", staged + 1);

  burst_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n) burst_close |-> int'(burst.len) == staged)
  else $error("%m: burst of %0d beats queued with length %0d", staged + 1, int'(burst.len) + 1);

  burst_addr_a :
  assert property (@(posedge clk) disable iff (!rst_n) burst_close |-> burst.addr == start)
  else $error("%m: burst queued at beat %h, its first beat is at %h", burst.addr, start);

  beat_contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_push |-> beat_addr == start + BEAT_ADDR_W'(staged))
  else $error("%m: beat %0d of a burst at %h staged for %h", staged, start, beat_addr);

  burst_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_close |-> 8'(burst.addr[6:0]) + 8'(burst.len) <= 8'd127)
  else $error("%m: burst at beat %h of %0d beats crosses 4 KB", burst.addr, int'(burst.len) + 1);

  head_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lane_burst_empty |-> 8'(head.addr[6:0]) + 8'(head.len) <= 8'd127)
  else $error("%m: queue head at beat %h of %0d beats crosses 4 KB", head.addr,
              int'(head.len) + 1);

endmodule

bind hrs_dma_lane hrs_dma_lane_checker #(
    .FRAME_W(FRAME_W),
    .BURST_W(BURST_W)
) lane_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .lane_valid_s5   (lane_valid_s5),
    .lane_first_s5   (lane_first_s5),
    .lane_last_s5    (lane_last_s5),
    .beat_push       (beat_push),
    .beat_addr       (beat_addr),
    .burst_close     (lane_burst_push),
    .burst_data      (burst),
    .lane_burst_empty(lane_burst_empty),
    .lane_burst_data (lane_burst_data)
);
