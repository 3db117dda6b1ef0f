// ----------------------------------------------------------------------------
// hrs_dma_lane_formal.sv : burst cutting proofs of one DMA lane
// ----------------------------------------------------------------------------

module hrs_dma_lane_formal
  import hrs_pkg::*;
#(
    parameter int STAGE_DEPTH = 64,
    parameter int BURST_DEPTH = 16,
    parameter int FRAME_W = 3,
    parameter int BURST_W = (AXI_ADDR_W - 5) + 4 + FRAME_W + 12
) (
    input logic                  clk,
    // Bins at stage s5 of hrs_dma, free under the block rule below
    input logic                  lane_valid_s5,
    input logic [   2*W_OUT-1:0] lane_data_s5,
    input logic [           1:0] lane_position_s5,
    input logic                  lane_first_s5,
    input logic                  lane_last_s5,
    input logic [AXI_ADDR_W-1:0] lane_chan_addr_s5,
    input logic [   FRAME_W-1:0] lane_frame_index_s5,
    input logic [          11:0] lane_chirp_s5,
    // Burst arbiter, free
    input logic                  lane_beat_pop,
    input logic                  lane_burst_pop
);

  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;
  localparam int STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int BURST_CNT_W = $clog2(BURST_DEPTH + 1);

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [3:0]             len;
    logic [FRAME_W-1:0]     frame_index;
    logic [11:0]            chirp;
  } burst_t;

  logic                   rst_n;
  logic [AXI_DATA_W-1:0]  lane_beat_data;
  logic                   lane_beat_empty;
  logic [STAGE_CNT_W-1:0] lane_beat_count;
  logic [    BURST_W-1:0] lane_burst_data;
  logic                   lane_burst_empty;
  logic [BURST_CNT_W-1:0] lane_burst_count;
  logic                   lane_burst_push;

  hrs_dma_lane #(
      .STAGE_DEPTH(STAGE_DEPTH),
      .BURST_DEPTH(BURST_DEPTH),
      .FRAME_W    (FRAME_W),
      .BURST_W    (BURST_W)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lane_valid_s5      (lane_valid_s5),
      .lane_data_s5       (lane_data_s5),
      .lane_position_s5   (lane_position_s5),
      .lane_first_s5      (lane_first_s5),
      .lane_last_s5       (lane_last_s5),
      .lane_chan_addr_s5  (lane_chan_addr_s5),
      .lane_frame_index_s5(lane_frame_index_s5),
      .lane_chirp_s5      (lane_chirp_s5),
      .lane_beat_pop      (lane_beat_pop),
      .lane_beat_data     (lane_beat_data),
      .lane_beat_empty    (lane_beat_empty),
      .lane_beat_count    (lane_beat_count),
      .lane_burst_pop     (lane_burst_pop),
      .lane_burst_data    (lane_burst_data),
      .lane_burst_empty   (lane_burst_empty),
      .lane_burst_count   (lane_burst_count),
      .lane_burst_push    (lane_burst_push)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ==========================================================================
  // Blocks
  // ==========================================================================

  // The bins reach s5 in the order and with the sideband of the back end,
  // five cycles later. A block starts with first and ends with last, and
  // first comes only between blocks. Positions, gaps, addresses and the
  // length of a block are free.
  logic in_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
    end else if (lane_valid_s5) begin
      in_block_q <= !lane_last_s5;
    end
  end

  lane_first_between_blocks_m :
  assume property (@(posedge clk) !(rst_n && lane_valid_s5 && lane_first_s5 && in_block_q));

  // ==========================================================================
  // Beats of the open burst
  // ==========================================================================

  // The wrapper counts the beats staged since the last burst closed and
  // keeps the address of the first of them.
  logic                   beat_push;
  logic                   burst_close;
  burst_t                 burst;
  logic [BEAT_ADDR_W-1:0] beat_addr;
  logic [            4:0] staged_q;
  logic [BEAT_ADDR_W-1:0] start_q;
  logic [BEAT_ADDR_W-1:0] start;

  assign beat_push   = dut.beat_push;
  assign beat_addr   = dut.beat_addr;
  assign burst_close = lane_burst_push;
  assign burst       = burst_t'(dut.burst);
  assign start       = staged_q == '0 ? beat_addr : start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= '0;
      start_q  <= '0;
    end else if (beat_push) begin
      staged_q <= burst_close ? 5'd0 : (staged_q == 5'd31 ? staged_q : staged_q + 5'd1);
      start_q  <= start;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A burst is pushed only with a beat, and the last beat of a block
  // closes its burst
  lane_close_beat_a :
  assert property (@(posedge clk) !(rst_n && burst_close) || beat_push);

  lane_close_last_a :
  assert property (@(posedge clk) !(rst_n && beat_push && lane_last_s5) || burst_close);

  // At most 16 beats
  lane_burst_len_a :
  assert property (@(posedge clk) !(rst_n && beat_push) || staged_q <= 5'd15);

  // The queued length counts the beats staged for the burst
  lane_burst_beats_a :
  assert property (@(posedge clk) !(rst_n && burst_close) || {1'b0, burst.len} == staged_q);

  // Beat k of a burst is staged for address A + 32k, A the queued address
  lane_burst_addr_a :
  assert property (@(posedge clk) !(rst_n && burst_close) || burst.addr == start);

  lane_beat_contiguous_a :
  assert property (@(posedge clk) !(rst_n && beat_push)
                   || beat_addr == start + BEAT_ADDR_W'(staged_q));

  // No burst crosses a 4 KB boundary
  lane_burst_page_a :
  assert property (@(posedge clk) !(rst_n && burst_close)
                   || {1'b0, burst.addr[6:0]} + 8'(burst.len) <= 8'd127);

  // White-box lemmas: the open burst and every burst held in the queue lie
  // inside one page, the queue pointers agree with its count, and the
  // staging output stage never holds more than its two words. They are
  // proved like every other property and make the head properties inductive.
  localparam int B_PTR_W = $clog2(BURST_DEPTH);

  logic [B_PTR_W-1:0]     burst_rd;
  logic [B_PTR_W-1:0]     burst_wr;
  logic [BURST_DEPTH-1:0] held_ok;

  assign burst_rd = dut.bursts.g_flops.rd_ptr_q;
  assign burst_wr = dut.bursts.wr_ptr_q;

  for (genvar i = 0; i < BURST_DEPTH; i++) begin : g_held
    burst_t held;

    assign held = burst_t'(dut.bursts.g_flops.mem[i]);
    assign held_ok[i] = (B_PTR_W'(i) - burst_rd >= B_PTR_W'(lane_burst_count)
                         && lane_burst_count != BURST_CNT_W'(BURST_DEPTH))
                        || {1'b0, held.addr[6:0]} + 8'(held.len) <= 8'd127;
  end

  lane_lemma_open_a :
  assert property (@(posedge clk) !rst_n
                   || (dut.open_beats_q == staged_q
                       && dut.open_beats_q <= 5'd15
                       && (in_block_q || dut.open_beats_q == '0)
                       && (dut.open_beats_q == '0
                           || (dut.open_addr_q == start_q
                               && dut.next_addr_q == start_q + BEAT_ADDR_W'(dut.open_beats_q)
                               && {1'b0, start_q[6:0]} + 8'(dut.open_beats_q) <= 8'd127))));

  lane_lemma_queue_a :
  assert property (@(posedge clk) !rst_n
                   || (lane_burst_count <= BURST_CNT_W'(BURST_DEPTH)
                       && burst_wr == burst_rd + B_PTR_W'(lane_burst_count)
                       && lane_burst_empty == (lane_burst_count == '0)
                       && dut.burst_full == (lane_burst_count == BURST_CNT_W'(BURST_DEPTH))
                       && held_ok == '1
                       && 3'(dut.stage.g_ram.out_count_q)
                          + 3'(dut.stage.g_ram.ram_read_q) <= 3'd2));

  // What the burst arbiter sees: the queue head is a burst inside one page,
  // and a staged beat stays shown until it is popped
  burst_t head;
  logic   beat_held_q;

  assign head = burst_t'(lane_burst_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_held_q <= 1'b0;
    end else begin
      beat_held_q <= !lane_beat_empty && !lane_beat_pop;
    end
  end

  lane_head_page_a :
  assert property (@(posedge clk) !rst_n || lane_burst_empty
                   || {1'b0, head.addr[6:0]} + 8'(head.len) <= 8'd127);

  lane_beat_held_a :
  assert property (@(posedge clk) !(rst_n && beat_held_q) || !lane_beat_empty);

  // ==========================================================================
  // Reachability
  // ==========================================================================

  lane_sixteen_beats_c :
  cover property (@(posedge clk) rst_n && burst_close && burst.len == 4'd15);

  lane_page_cut_c :
  cover property (@(posedge clk) rst_n && burst_close && !lane_last_s5 && burst.len != 4'd15);

  lane_queue_full_c :
  cover property (@(posedge clk) rst_n && dut.burst_full);

endmodule
