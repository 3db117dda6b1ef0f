// ----------------------------------------------------------------------------
// hrs_macro_sp_model.sv : behaviour of a one-port ASAP7 RAM macro
// ----------------------------------------------------------------------------

`ifndef SYNTHESIS
module hrs_macro_sp_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Every access, a write too, drives the old word. The output is unknown
  // after an idle cycle, so a wrapper that relies on it holding shows up.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
`endif
