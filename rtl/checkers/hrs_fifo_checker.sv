// ----------------------------------------------------------------------------
// hrs_fifo_checker.sv : FIFO handshake and occupancy assertions
// ----------------------------------------------------------------------------

module hrs_fifo_checker
  import hrs_macro_pkg::*;
#(
    parameter int DEPTH = 8,
    parameter int WIDTH = 32,
    parameter int ALMOST_FULL = DEPTH - 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       fifo_push,
    input logic [          WIDTH-1:0] fifo_push_data,
    input logic                       fifo_full,
    input logic                       fifo_almost_full,
    input logic                       fifo_pop,
    input logic [          WIDTH-1:0] fifo_pop_data,
    input logic                       fifo_empty,
    input logic [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] ALMOST_FULL_COUNT = COUNT_W'(ALMOST_FULL);

  // Caller rules
  push_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_full && fifo_push |-> fifo_pop && !fifo_empty)
  else $error("%m: push while full without a pop");

  pop_when_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_empty |-> !fifo_pop)
  else $error("%m: pop while empty");

  // Occupancy
  if (DEPTH + 1 < (1 << COUNT_W)) begin : g_count_bound
    count_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FULL_COUNT)
    else $error("%m: count %0d over depth %0d", fifo_count, DEPTH);
  end

  full_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_full == (fifo_count == FULL_COUNT))
  else $error("%m: full flag disagrees with count %0d", fifo_count);

  almost_full_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_almost_full == (fifo_count >= ALMOST_FULL_COUNT))
  else $error("%m: almost-full flag disagrees with count %0d", fifo_count);

  empty_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_empty |-> fifo_count != '0)
  else $error("%m: data shown with a count of zero");

  // Head word holds until popped
  head_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fifo_empty && !fifo_pop |=> !fifo_empty && $stable(
      fifo_pop_data
  ))
  else $error("%m: head word changed without a pop");

  // ==========================================================================
  // Word order and occupancy against a model queue
  // ==========================================================================

  // A FIFO on RAM shows a new word two cycles after its push
  localparam int FILL_LAG = DEPTH * WIDTH <= FLOP_LIMIT_BITS ? 0 : 2;

  logic             model_push;
  logic             model_pop;
  logic [WIDTH-1:0] model_words [$];
  logic [WIDTH-1:0] model_head;
  int               model_count;
  int               lag_count;

  assign model_push = fifo_push && (!fifo_full || model_pop);
  assign model_pop  = fifo_pop && !fifo_empty;
  always_comb begin
    model_count = model_words.size();
    model_head  = model_count != 0 ? model_words[0] : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_words.delete();
      lag_count <= 0;
    end else begin
      if (model_pop && model_count != 0) begin
        void'(model_words.pop_front());
      end
      if (model_push) begin
        model_words.push_back(fifo_push_data);
      end
      lag_count <= fifo_empty && fifo_count != '0 ? lag_count + 1 : 0;
    end
  end

  word_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_pop && !fifo_empty |-> model_count != 0 && fifo_pop_data == model_head)
  else $error("%m: popped word is not the oldest word pushed");

  model_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) == model_count)
  else $error("%m: count %0d, but %0d words were pushed and not popped", fifo_count, model_count);

  fill_lag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_empty && fifo_count != '0 |-> lag_count < FILL_LAG)
  else $error("%m: words held but not shown for %0d cycles", lag_count + 1);

endmodule

bind hrs_fifo hrs_fifo_checker #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .ALMOST_FULL(ALMOST_FULL)
) fifo_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fifo_push       (fifo_push),
    .fifo_push_data  (fifo_push_data),
    .fifo_full       (fifo_full),
    .fifo_almost_full(fifo_almost_full),
    .fifo_pop        (fifo_pop),
    .fifo_pop_data   (fifo_pop_data),
    .fifo_empty      (fifo_empty),
    .fifo_count      (fifo_count)
);
