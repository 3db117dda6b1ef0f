// ----------------------------------------------------------------------------
// hrs_mitigate_checker.sv : mitigation protocol and queue assertions
// ----------------------------------------------------------------------------

module hrs_mitigate_checker
  import hrs_pkg::*;
#(
    parameter int N_LANES = 2
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      be_en,
    input logic                                      mit_in_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the first flag and the group of the input sideband are read
    input hrs_block_sb_t                             mit_in_sb,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                      mit_out_valid,
    input hrs_cbuf_word_t [N_LANES-1:0]              mit_out_data,
    input hrs_block_sb_t                             mit_out_sb,
    input logic           [N_LANES-1:0]              queue_full,
    input logic           [N_LANES-1:0]              queue_push,
    input logic           [N_LANES-1:0]              open_parity,
    input logic           [N_LANES-1:0][INDEX_W-1:0] close_start,
    input logic           [N_LANES-1:0][INDEX_W-1:0] close_end,
    input logic           [N_LANES-1:0]              close_interp,
    input logic           [N_LANES-1:0][        1:0] close_anchor
);

  // Detector stages, delay line and repair stages
  localparam int LATENCY = 5 + 128 + 4;
  localparam int ANCHOR_MAX = 8;
  localparam int INTERP_MAX = 96;

  // ==========================================================================
  // Fixed latency in enabled cycles
  // ==========================================================================

  logic [LATENCY-1:0] valid_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else if (be_en) begin
      valid_line <= {valid_line[LATENCY-2:0], mit_in_valid};
    end
  end

  latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) mit_out_valid == valid_line[LATENCY-1])
  else $error("%m: output valid does not follow the input by %0d cycles", LATENCY);

  // ==========================================================================
  // Back-end protocol at the output
  // ==========================================================================

  hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) !be_en |=> $stable(
      mit_out_valid
  ) && $stable(
      mit_out_data
  ) && $stable(
      mit_out_sb
  ))
  else $error("%m: output moved while the enable was low");

  // Block in progress at the output, tracked over enabled cycles
  logic                 in_block;
  logic [   SLOT_W-1:0] block_slot;
  logic [CHANNEL_W-1:0] block_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block <= 1'b0;
    end else if (be_en && mit_out_valid) begin
      in_block <= !mit_out_sb.last;
    end
  end

  always_ff @(posedge clk) begin
    if (be_en && mit_out_valid) begin
      block_slot  <= mit_out_sb.slot;
      block_group <= mit_out_sb.group;
    end
  end

  contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n) be_en && in_block |-> mit_out_valid)
  else $error("%m: gap inside an output block");

  sideband_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && in_block && mit_out_valid
      |-> !mit_out_sb.first && mit_out_sb.slot == block_slot && mit_out_sb.group == block_group)
  else $error("%m: sideband changed inside a block");

  // ==========================================================================
  // Channel groups at the input
  // ==========================================================================

  // The detector reads a block's table entry before the previous block has
  // left its burst state, which needs a new group at every block
  logic                 seen_block;
  logic [CHANNEL_W-1:0] last_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_block <= 1'b0;
    end else if (be_en && mit_in_valid && mit_in_sb.first) begin
      seen_block <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (be_en && mit_in_valid && mit_in_sb.first) begin
      last_group <= mit_in_sb.group;
    end
  end

  group_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && mit_in_valid && mit_in_sb.first && seen_block |-> mit_in_sb.group != last_group)
  else $error("%m: two consecutive blocks of channel group %0d", last_group);

  // ==========================================================================
  // Burst queues
  // ==========================================================================

  queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) be_en |-> (queue_full & queue_push) == '0)
  else $error("%m: burst queue overflow");

  // ==========================================================================
  // Burst extents
  // ==========================================================================

  // A toggle of the detector's block parity starts a new block
  logic [N_LANES-1:0]              parity_prev_q;
  logic [N_LANES-1:0]              parity_changed;
  logic [N_LANES-1:0]              block_closed_q;
  logic [N_LANES-1:0][INDEX_W-1:0] block_end_q;

  assign parity_changed = open_parity ^ parity_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_prev_q  <= '0;
      block_closed_q <= '0;
    end else if (be_en) begin
      parity_prev_q  <= open_parity;
      block_closed_q <= queue_push | (block_closed_q & ~parity_changed);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      if (be_en && queue_push[lane]) begin
        block_end_q[lane] <= close_end[lane];
      end
    end
  end

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_extent
    extent_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        be_en && queue_push[lane] |-> close_start[lane] <= close_end[lane])
    else $error("%m: lane %0d burst ends before it starts", lane);

    // Bursts of one block are closed in order and never overlap
    order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        be_en && queue_push[lane] && block_closed_q[lane] && !parity_changed[lane]
        |-> close_start[lane] > block_end_q[lane])
    else $error("%m: lane %0d burst overlaps the one before it", lane);

    // Both interpolation anchors lie inside the block
    interp_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        be_en && queue_push[lane] && close_interp[lane]
        |-> close_start[lane] >= INDEX_W'(ANCHOR_MAX >> close_anchor[lane])
        && close_end[lane] - close_start[lane] < INDEX_W'(INTERP_MAX))
    else $error("%m: lane %0d interpolated burst out of bounds", lane);
  end

endmodule

bind hrs_mitigate hrs_mitigate_checker #(
    .N_LANES(N_LANES)
) mitigate_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .be_en        (be_en),
    .mit_in_valid (mit_in_valid),
    .mit_in_sb    (mit_in_sb),
    .mit_out_valid(mit_out_valid),
    .mit_out_data (mit_out_data),
    .mit_out_sb   (mit_out_sb),
    .queue_full   (queue_full),
    .queue_push   (detect_close),
    .open_parity  (detect_open_parity),
    .close_start  (detect_close_start),
    .close_end    (detect_close_end),
    .close_interp (detect_close_interp),
    .close_anchor (detect_close_anchor)
);
