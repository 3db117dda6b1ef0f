// ----------------------------------------------------------------------------
// hrs_skid_formal.sv : skid buffer order and handshake proofs
// ----------------------------------------------------------------------------

module hrs_skid_formal #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track
);

  logic             rst_n;
  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  hrs_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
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

  logic       in_accept;
  logic       out_accept;
  logic [1:0] level_q;

  assign in_accept  = in_valid && in_ready;
  assign out_accept = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + 2'(in_accept) - 2'(out_accept);
    end
  end

  // ==========================================================================
  // Tracked word
  // ==========================================================================

  logic             armed_q;
  logic             done_q;
  logic [WIDTH-1:0] tracked_q;
  logic [      1:0] ahead_q;
  logic             tracked_pop;

  assign tracked_pop = armed_q && out_accept && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      done_q  <= 1'b0;
      ahead_q <= '0;
    end else if (!armed_q && !done_q) begin
      if (in_accept && track) begin
        armed_q <= 1'b1;
        ahead_q <= level_q - 2'(out_accept);
      end
    end else if (armed_q && out_accept) begin
      if (ahead_q == '0) begin
        armed_q <= 1'b0;
        done_q  <= 1'b1;
      end else begin
        ahead_q <= ahead_q - 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!armed_q && !done_q && in_accept && track) begin
      tracked_q <= in_data;
    end
  end

  // ==========================================================================
  // Output history
  // ==========================================================================

  logic             stalled_q;
  logic             running_q;
  logic [WIDTH-1:0] out_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
      running_q <= 1'b0;
    end else begin
      stalled_q <= out_valid && !out_ready;
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) out_data_q <= out_data;

  // ==========================================================================
  // Properties
  // ==========================================================================

  skid_order_a :
  assert property (@(posedge clk) !(rst_n && tracked_pop) || out_data == tracked_q);

  skid_kept_a :
  assert property (@(posedge clk) !(rst_n && armed_q) || ahead_q < level_q);

  skid_level_bound_a :
  assert property (@(posedge clk) !rst_n || level_q <= 2'd2);

  skid_valid_a :
  assert property (@(posedge clk) !rst_n || out_valid == (level_q != '0));

  // in_ready is a flop, so it rises one cycle after reset
  skid_ready_a :
  assert property (@(posedge clk) !rst_n || in_ready == (level_q != 2'd2 && running_q));

  skid_out_stable_a :
  assert property (@(posedge clk) !(rst_n && stalled_q) || (out_valid && out_data == out_data_q));

  skid_reset_a :
  assert property (@(posedge clk) rst_n || (!in_ready && !out_valid));

endmodule
