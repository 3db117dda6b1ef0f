// ----------------------------------------------------------------------------
// hrs_fifo_formal.sv : FIFO order, occupancy and flag proofs
// ----------------------------------------------------------------------------

module hrs_fifo_formal #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8,
    parameter int ALMOST_FULL = DEPTH - 2,
    parameter int FILL_LAG = 0,
    parameter logic [WIDTH-1:0] CHECK_MASK = '1
) (
    input logic             clk,
    input logic             fifo_push,
    input logic [WIDTH-1:0] fifo_push_data,
    input logic             fifo_pop,
    input logic             track
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic                       rst_n;
  logic                       fifo_full;
  logic                       fifo_almost_full;
  logic [          WIDTH-1:0] fifo_pop_data;
  logic                       fifo_empty;
  logic [$clog2(DEPTH+1)-1:0] fifo_count;

  hrs_fifo #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .ALMOST_FULL(ALMOST_FULL)
  ) dut (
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

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ==========================================================================
  // Shadow occupancy
  // ==========================================================================

  logic             push_accept;
  logic             pop_accept;
  logic [COUNT_W:0] level_q;

  assign pop_accept  = fifo_pop && !fifo_empty;
  assign push_accept = fifo_push && (!fifo_full || pop_accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + (COUNT_W + 1)'(push_accept) - (COUNT_W + 1)'(pop_accept);
    end
  end

  // ==========================================================================
  // Tracked word
  // ==========================================================================

  // One word, picked by the free input track, is followed from push to pop.
  // The words ahead of it are counted down as they leave.
  logic               armed_q;
  logic               done_q;
  logic [  WIDTH-1:0] tracked_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               tracked_pop;

  assign tracked_pop = armed_q && pop_accept && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      done_q  <= 1'b0;
      ahead_q <= '0;
    end else if (!armed_q && !done_q) begin
      if (push_accept && track) begin
        armed_q <= 1'b1;
        ahead_q <= fifo_count - COUNT_W'(pop_accept);
      end
    end else if (armed_q && pop_accept) begin
      if (ahead_q == '0) begin
        armed_q <= 1'b0;
        done_q  <= 1'b1;
      end else begin
        ahead_q <= ahead_q - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!armed_q && !done_q && push_accept && track) begin
      tracked_q <= fifo_push_data;
    end
  end

  // ==========================================================================
  // Head word history
  // ==========================================================================

  logic             held_q;
  logic [WIDTH-1:0] head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= !fifo_empty && !fifo_pop;
    end
  end

  always_ff @(posedge clk) head_q <= fifo_pop_data;

  // ==========================================================================
  // Words held but not yet shown
  // ==========================================================================

  logic [1:0] lag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_q <= '0;
    end else if (fifo_empty && fifo_count != '0) begin
      lag_q <= lag_q == 2'd3 ? lag_q : lag_q + 2'd1;
    end else begin
      lag_q <= '0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  fifo_kept_a :
  assert property (@(posedge clk) !(rst_n && armed_q) || ahead_q < fifo_count);

  fifo_count_a :
  assert property (@(posedge clk) !rst_n || {1'b0, fifo_count} == level_q);

  fifo_count_bound_a :
  assert property (@(posedge clk) !rst_n || fifo_count <= COUNT_W'(DEPTH));

  fifo_full_a :
  assert property (@(posedge clk) !rst_n || fifo_full == (fifo_count == COUNT_W'(DEPTH)));

  fifo_almost_full_a :
  assert property (@(posedge clk) !rst_n
                   || fifo_almost_full == (fifo_count >= COUNT_W'(ALMOST_FULL)));

  fifo_empty_a :
  assert property (@(posedge clk) !rst_n || fifo_empty || fifo_count != '0);

  fifo_fill_lag_a :
  assert property (@(posedge clk) !rst_n || !fifo_empty || fifo_count == '0
                   || lag_q < 2'(FILL_LAG));

  fifo_head_held_a :
  assert property (@(posedge clk) !(rst_n && held_q) || !fifo_empty);

  // Word order
  // A zero mask leaves the data out of the proof, for the control-only runs.
  if (CHECK_MASK != '0) begin : g_data
    fifo_order_a :
    assert property (@(posedge clk) !(rst_n && tracked_pop)
                     || (fifo_pop_data & CHECK_MASK) == (tracked_q & CHECK_MASK));

    fifo_head_stable_a :
    assert property (@(posedge clk) !(rst_n && held_q)
                     || (fifo_pop_data & CHECK_MASK) == (head_q & CHECK_MASK));
  end

endmodule
