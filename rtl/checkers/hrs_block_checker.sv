// ----------------------------------------------------------------------------
// hrs_block_checker.sv : back-end block protocol assertions
// ----------------------------------------------------------------------------

module hrs_block_checker
  import hrs_pkg::*;
#(
    // Require 2^log2n samples per block
    parameter bit CHECK_LENGTH = 1'b1
) (
    input logic          clk,
    input logic          rst_n,
    input logic          be_en,
    input logic          valid,
    input hrs_block_sb_t sb
);

  // ==========================================================================
  // Tracking state
  // ==========================================================================

  logic                         moved;
  logic                         block_open;
  // verilator lint_off UNUSEDSIGNAL
  // First and last of the held sideband are never compared.
  hrs_block_sb_t                block_sb;
  // verilator lint_on UNUSEDSIGNAL
  logic          [  SAMPLE_W:0] block_count;
  logic          [  SAMPLE_W:0] sample_count;
  logic                         chirp_open;
  logic          [  SLOT_W-1:0] chirp_slot;
  logic          [FIT_ID_W-1:0] chirp_fit_id;

  assign moved = be_en && valid;
  assign sample_count = sb.first ? '0 : block_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_open <= 1'b0;
      block_sb <= '0;
      block_count <= '0;
      chirp_open <= 1'b0;
      chirp_slot <= '0;
      chirp_fit_id <= '0;
    end else if (moved) begin
      block_open  <= !sb.last;
      block_count <= sample_count + 1'b1;
      if (sb.first) begin
        block_sb <= sb;
        chirp_open <= !sb.chirp_last;
        chirp_slot <= sb.slot;
        chirp_fit_id <= sb.fit_id;
      end
    end
  end

  // ==========================================================================
  // Block framing
  // ==========================================================================

  no_bubble_a :
  assert property (@(posedge clk) disable iff (!rst_n) be_en && block_open |-> valid)
  else $error("%m: valid dropped inside a block");

  starts_with_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) moved && !block_open |-> sb.first)
  else $error("%m: sample outside a block without first");

  no_restart_a :
  assert property (@(posedge clk) disable iff (!rst_n) moved && block_open |-> !sb.first)
  else $error("%m: first inside an open block");

  sideband_constant_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      moved && block_open |-> sb.chirp_last == block_sb.chirp_last && sb.slot == block_sb.slot
      && sb.fit_id == block_sb.fit_id && sb.group == block_sb.group && sb.log2n == block_sb.log2n
      && sb.exponent == block_sb.exponent)
  else $error("%m: sideband changed inside a block");

  // ==========================================================================
  // Block length
  // ==========================================================================

  if (CHECK_LENGTH) begin : g_length
    last_at_length_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        moved |-> sb.last == (sample_count == (SAMPLE_W + 1)'((1 << sb.log2n) - 1)))
    else $error("%m: block of other than 2^%0d samples", sb.log2n);
  end

  // ==========================================================================
  // Chirp
  // ==========================================================================

  one_slot_per_chirp_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      moved && sb.first && chirp_open |-> sb.slot == chirp_slot)
  else $error("%m: slot %0d inside a chirp of slot %0d", sb.slot, chirp_slot);

  one_fit_per_chirp_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      moved && sb.first && chirp_open |-> sb.fit_id == chirp_fit_id)
  else $error("%m: fit %0d inside a chirp of fit %0d", sb.fit_id, chirp_fit_id);

endmodule
