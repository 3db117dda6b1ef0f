// ----------------------------------------------------------------------------
// hrs_skid_checker.sv : skid buffer handshake assertions
// ----------------------------------------------------------------------------

module hrs_skid_checker #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // Reset
  // The first edge of the simulation is not checked. A reset synchronizer
  // that starts at zero gives the flops behind it no reset edge, so they
  // keep their start values until that clock edge.
  logic clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  ready_in_reset_a :
  assert property (@(posedge clk) clocked && !rst_n |-> !in_ready)
  else $error("%m: in_ready high in reset");

  valid_in_reset_a :
  assert property (@(posedge clk) clocked && !rst_n |-> !out_valid)
  else $error("%m: out_valid high in reset");

  // Producer side, checked on the caller
  in_valid_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("%m: in_valid dropped before in_ready");

  in_data_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(in_data))
  else $error("%m: in_data changed while stalled");

  // Consumer side
  out_valid_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("%m: out_valid dropped before out_ready");

  out_data_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ))
  else $error("%m: out_data changed while stalled");

  // ==========================================================================
  // Word order and occupancy against a model queue
  // ==========================================================================

  logic [WIDTH-1:0] model_words [$];
  logic [WIDTH-1:0] model_head;
  int               model_count;
  logic             running;

  always_comb begin
    model_count = model_words.size();
    model_head  = model_count != 0 ? model_words[0] : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_words.delete();
      running <= 1'b0;
    end else begin
      if (out_valid && out_ready && model_count != 0) begin
        void'(model_words.pop_front());
      end
      if (in_valid && in_ready) begin
        model_words.push_back(in_data);
      end
      running <= 1'b1;
    end
  end

  word_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready |-> model_count != 0 && out_data == model_head)
  else $error("%m: output word is not the oldest word accepted");

  model_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (model_count != 0))
  else $error("%m: out_valid disagrees with %0d words held", model_count);

  model_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (running && model_count < 2))
  else $error("%m: in_ready disagrees with %0d words held", model_count);

endmodule

bind hrs_skid hrs_skid_checker #(
    .WIDTH(WIDTH)
) skid_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
