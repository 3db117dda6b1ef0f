// ----------------------------------------------------------------------------
// hrs_mitigate_checker.sv : mitigation protocol and queue assertions
// ----------------------------------------------------------------------------

module hrs_mitigate_checker
  import hrs_pkg::*;
#(
    parameter int N_LANES = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         be_en,
    input logic                         mit_in_valid,
    input logic                         mit_out_valid,
    input hrs_cbuf_word_t [N_LANES-1:0] mit_out_data,
    input hrs_block_sb_t                mit_out_sb,
    input logic           [N_LANES-1:0] queue_full,
    input logic           [N_LANES-1:0] queue_push
);

  // Detector stages, delay line and repair stages
  localparam int LATENCY = 5 + 128 + 4;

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
  // Burst queues
  // ==========================================================================

  queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) be_en |-> (queue_full & queue_push) == '0)
  else $error("%m: burst queue overflow");

endmodule

bind hrs_mitigate hrs_mitigate_checker #(
    .N_LANES(N_LANES)
) mitigate_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .be_en        (be_en),
    .mit_in_valid (mit_in_valid),
    .mit_out_valid(mit_out_valid),
    .mit_out_data (mit_out_data),
    .mit_out_sb   (mit_out_sb),
    .queue_full   (queue_full),
    .queue_push   (detect_close)
);
