// ----------------------------------------------------------------------------
// hrs_port_checker.sv : reset rules at the block ports
// ----------------------------------------------------------------------------

module hrs_port_checker #(
    parameter int N_STREAMS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [N_STREAMS-1:0] s_axis_tready,
    input logic                 m_axi_awvalid,
    input logic                 m_axi_wvalid,
    input logic                 m_axi_bready,
    input logic                 apb_pready,
    input logic                 apb_pslverr,
    input logic                 apb_psel,
    input logic                 apb_penable,
    input logic                 irq
);

  // The block leaves reset on the second rising edge after rst_n rises, so
  // its outputs may first change after that edge.
  localparam int RELEASE_EDGES = 2;

  // tready may be a flop set by the first edge out of reset, so it must be
  // high one edge later.
  localparam int READY_EDGES = 3;

  int   released_edges = 0;
  logic block_in_reset;
  logic ready_due;
  logic clocked = 1'b0;

  // The first edge of the simulation is not checked. A reset synchronizer
  // that starts at zero gives the flops behind it no reset edge, so they
  // hold their start values until that clock edge.
  always @(posedge clk) clocked <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_edges <= 0;
    else if (released_edges < READY_EDGES) released_edges <= released_edges + 1;
  end

  assign block_in_reset = clocked && (!rst_n || released_edges < RELEASE_EDGES);
  assign ready_due      = clocked && rst_n && released_edges >= READY_EDGES;

  // ==========================================================================
  // Outputs in reset
  // ==========================================================================

  a_tready_reset: assert property (@(posedge clk)
    block_in_reset |-> s_axis_tready == '0)
    else $error("s_axis_tready high in reset");

  a_axi_reset: assert property (@(posedge clk)
    block_in_reset |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
    else $error("AXI awvalid, wvalid or bready high in reset");

  a_pready_reset: assert property (@(posedge clk)
    block_in_reset |-> !apb_pready)
    else $error("apb_pready high in reset");

  a_irq_reset: assert property (@(posedge clk)
    block_in_reset |-> !irq)
    else $error("irq high in reset");

  // ==========================================================================
  // Outputs out of reset
  // ==========================================================================

  a_tready_high: assert property (@(posedge clk)
    ready_due |-> s_axis_tready == '1)
    else $error("s_axis_tready low out of reset (%b)", $sampled(s_axis_tready));

  a_outputs_known: assert property (@(posedge clk)
    clocked && !block_in_reset |-> !$isunknown({s_axis_tready, m_axi_awvalid, m_axi_wvalid,
                                     m_axi_bready, irq}))
    else $error("unknown value on a control output");

  a_apb_known: assert property (@(posedge clk)
    clocked && !block_in_reset && apb_psel && apb_penable |-> !$isunknown(apb_pready) &&
                                                   (!apb_pready || !$isunknown(apb_pslverr)))
    else $error("unknown pready or pslverr in an access phase");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_reset_in_access: cover property (@(posedge clk)
    clocked && $fell(rst_n) && $past(apb_psel));

  c_access_after_reset: cover property (@(posedge clk)
    clocked && $rose(rst_n) && apb_psel);

endmodule
