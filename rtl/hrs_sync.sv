// ----------------------------------------------------------------------------
// hrs_sync.sv : flip-flop synchronizer of a level or a bus
// ----------------------------------------------------------------------------

module hrs_sync #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] data_async,
    output logic [WIDTH-1:0] data_sync
);

  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  // Each stage drives only the next, so a stage that goes metastable has a
  // whole cycle to resolve
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], data_async};
    end
  end

  assign data_sync = stage_q[STAGES-1];

  // Elaboration checks
  if (STAGES < 2 || WIDTH < 1) begin : g_bad_build
    $error("hrs_sync: %0d stages of %0d bits", STAGES, WIDTH);
  end

endmodule
