// ----------------------------------------------------------------------------
// hrs_ref_extract_checker.sv : reference extractor assertions
// ----------------------------------------------------------------------------

module hrs_ref_extract_checker #(
    parameter int MAG_FLOOR  = 512,
    parameter int MAG_WINDOW = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sample_s1,
    input logic               open_s1,
    input logic               acquired_eff,
    input logic               anchor,
    input logic               in_window,
    input logic               near,
    input logic        [19:0] magnitude_s1,
    input logic        [19:0] level,
    input logic        [ 7:0] plaus_s1,
    input logic signed [31:0] deviation,
    input logic        [15:0] count,
    input logic               sample_s4,
    input logic               zero_s4,
    input logic        [32:0] step_res_s4,
    input logic        [47:0] residual,
    input logic               ref_out_valid,
    input logic signed [31:0] ref_out_residual,
    input logic               ref_out_done
);

  logic [32:0] limit;
  logic [32:0] magnitude;

  assign limit = {1'b0, plaus_s1, 24'h000000};
  assign magnitude = deviation < 0 ? 33'(-33'(deviation)) : 33'(deviation);

  // The one-subtraction window test agrees with |deviation| <= limit
  window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_s1 && acquired_eff |-> in_window == (magnitude <= limit))
  else $error("%m: window test %0d, deviation %0d, limit %0d", in_window, deviation, limit);

  // The two-compare magnitude window agrees with |magnitude - level| <= level >> MAG_WINDOW
  logic [20:0] level_distance;

  assign level_distance = magnitude_s1 >= level ? 21'(magnitude_s1 - level)
      : 21'(level - magnitude_s1);

  near_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_s1 && acquired_eff |-> near == (level_distance <= 21'(level >> MAG_WINDOW)))
  else $error("%m: magnitude window %0d, magnitude %0d, level %0d", near, magnitude_s1, level);

  // The average starts at a usable magnitude and moves only towards good ones
  level_floor_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_s1 && acquired_eff |-> level >= 20'(MAG_FLOOR))
  else $error("%m: magnitude average %0d under the floor", level);

  anchor_a :
  assert property (@(posedge clk) disable iff (!rst_n) anchor |-> !acquired_eff)
  else $error("%m: anchor after acquisition");

  // The implausible count only grows inside a chirp
  count_a :
  assert property (@(posedge clk) disable iff (!rst_n) !open_s1 |=> count >= $past(count))
  else $error("%m: implausible count fell");

  // Each sample moves the residual by its 33-bit step, sign-extended. The
  // expected value is built by replication so that it does not depend on how
  // a simulator extends a cast.
  logic        moved_q;
  logic [32:0] step_q;
  logic [47:0] residual_q;
  logic [47:0] step_expected;
  logic [47:0] residual_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q <= 1'b0;
    end else begin
      moved_q <= sample_s4 && !zero_s4;
    end
  end

  always_ff @(posedge clk) begin
    step_q     <= step_res_s4;
    residual_q <= residual;
  end

  assign step_expected  = {{15{step_q[32]}}, step_q};
  assign residual_moved = residual - residual_q;

  residual_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) moved_q |-> residual_moved == step_expected)
  else $error("%m: residual moved by %h, step %h", residual_moved, step_expected);

  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) ref_out_valid |-> !$isunknown(
      ref_out_residual
  ))
  else $error("%m: unknown residual");

  done_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ref_out_done))
  else $error("%m: unknown chirp end");

endmodule

bind hrs_ref_extract hrs_ref_extract_checker #(
    .MAG_FLOOR (MAG_FLOOR),
    .MAG_WINDOW(MAG_WINDOW)
) ref_extract_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .sample_s1       (sample_s1),
    .open_s1         (open_s1),
    .acquired_eff    (acquired_eff),
    .anchor          (anchor),
    .in_window       (in_window),
    .near            (near),
    .magnitude_s1    (magnitude_s1),
    .level           (level),
    .plaus_s1        (plaus_s1),
    .deviation       (deviation),
    .count           (count),
    .sample_s4       (sample_s4),
    .zero_s4         (zero_s4),
    .step_res_s4     (step_res_s4),
    .residual        (residual_value),
    .ref_out_valid   (ref_out_valid),
    .ref_out_residual(ref_out_residual),
    .ref_out_done    (ref_out_done)
);
