// ----------------------------------------------------------------------------
// hrs_dma_lane.sv : beat packing, burst cutting and staging per lane
// ----------------------------------------------------------------------------

module hrs_dma_lane
  import hrs_pkg::*;
#(
    parameter int STAGE_DEPTH = 64,
    parameter int BURST_DEPTH = 16,
    parameter int FRAME_W     = 3,
    parameter int BURST_W     = 46,
    parameter int STAGE_CNT_W = $clog2(STAGE_DEPTH + 1),
    parameter int BURST_CNT_W = $clog2(BURST_DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Bins, aligned with their block's addresses
    input  logic                   lane_valid_s5,
    input  logic [    2*W_OUT-1:0] lane_data_s5,
    input  logic [            1:0] lane_position_s5,
    input  logic                   lane_first_s5,
    input  logic                   lane_last_s5,
    input  logic [ AXI_ADDR_W-1:0] lane_chan_addr_s5,
    input  logic [    FRAME_W-1:0] lane_frame_index_s5,
    input  logic [           11:0] lane_chirp_s5,
    // Staged beats
    input  logic                   lane_beat_pop,
    output logic [ AXI_DATA_W-1:0] lane_beat_data,
    output logic                   lane_beat_empty,
    output logic [STAGE_CNT_W-1:0] lane_beat_count,
    // Complete bursts
    input  logic                   lane_burst_pop,
    output logic [    BURST_W-1:0] lane_burst_data,
    output logic                   lane_burst_empty,
    output logic [BURST_CNT_W-1:0] lane_burst_count,
    output logic                   lane_burst_push
);

  logic unused_almost_full_1;
  logic unused_almost_full_2;

  localparam int BINS_PER_BEAT = AXI_DATA_W / (2 * W_OUT);
  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;
  localparam int MAX_BEATS = 16;
  localparam logic [6:0] LAST_BEAT_OF_PAGE = 7'h7F;

  // Burst queue entry
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [3:0]             len;
    logic [FRAME_W-1:0]     frame_index;
    logic [11:0]            chirp;
  } burst_t;

  // ==========================================================================
  // Beat packing
  // ==========================================================================

  logic [BINS_PER_BEAT-1:0][2*W_OUT-1:0] beat_q;
  logic [BINS_PER_BEAT-1:0][2*W_OUT-1:0] beat_next;
  logic [              1:0]              position;
  logic                                  beat_push;

  assign position  = lane_position_s5;
  assign beat_push = lane_valid_s5 && (position == 2'd3 || lane_last_s5);

  // A short final beat is padded with zero bins
  always_comb begin
    for (int j = 0; j < BINS_PER_BEAT; j++) begin
      if (2'(j) < position) begin
        beat_next[j] = beat_q[j];
      end else if (2'(j) == position) begin
        beat_next[j] = lane_data_s5;
      end else begin
        beat_next[j] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_s5 && !beat_push) begin
      beat_q <= beat_next;
    end
  end

  // ==========================================================================
  // Burst cutting
  // ==========================================================================

  logic   [BEAT_ADDR_W-1:0] next_addr_q;
  logic   [BEAT_ADDR_W-1:0] beat_addr;
  logic   [BEAT_ADDR_W-1:0] open_addr_q;
  logic   [BEAT_ADDR_W-1:0] burst_addr;
  logic   [            4:0] open_beats_q;
  logic   [            4:0] burst_beats;
  logic                     burst_close;
  burst_t                   burst;

  assign beat_addr = lane_first_s5 ? lane_chan_addr_s5[AXI_ADDR_W-1:5] : next_addr_q;
  assign burst_addr = open_beats_q == '0 ? beat_addr : open_addr_q;
  assign burst_beats = open_beats_q + 5'd1;
  assign burst_close = beat_push && (burst_beats == 5'(MAX_BEATS) ||
      beat_addr[6:0] == LAST_BEAT_OF_PAGE || lane_last_s5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_addr_q <= '0;
    end else if (beat_push) begin
      next_addr_q <= beat_addr + BEAT_ADDR_W'(1);
    end else if (lane_valid_s5 && lane_first_s5) begin
      next_addr_q <= beat_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_beats_q <= '0;
      open_addr_q  <= '0;
    end else if (beat_push) begin
      open_beats_q <= burst_close ? 5'd0 : burst_beats;
      open_addr_q  <= burst_addr;
    end
  end

  always_comb begin
    burst.addr        = burst_addr;
    burst.len         = 4'(burst_beats - 5'd1);
    burst.frame_index = lane_frame_index_s5;
    burst.chirp       = lane_chirp_s5;
  end

  assign lane_burst_push = burst_close;

  // ==========================================================================
  // Staging
  // ==========================================================================

  logic stage_full;
  logic burst_full;

  hrs_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) stage (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (beat_push),
      .fifo_push_data  (beat_next),
      .fifo_full       (stage_full),
      .fifo_almost_full(unused_almost_full_1),
      .fifo_pop        (lane_beat_pop),
      .fifo_pop_data   (lane_beat_data),
      .fifo_empty      (lane_beat_empty),
      .fifo_count      (lane_beat_count)
  );

  hrs_fifo #(
      .DEPTH(BURST_DEPTH),
      .WIDTH(BURST_W)
  ) bursts (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (burst_close),
      .fifo_push_data  (burst),
      .fifo_full       (burst_full),
      .fifo_almost_full(unused_almost_full_2),
      .fifo_pop        (lane_burst_pop),
      .fifo_pop_data   (lane_burst_data),
      .fifo_empty      (lane_burst_empty),
      .fifo_count      (lane_burst_count)
  );

  // Flags watched by the checker only
  logic unused_ok;
  assign unused_ok = ^{stage_full, burst_full, lane_chan_addr_s5[4:0]};

endmodule
