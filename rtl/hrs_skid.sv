// ----------------------------------------------------------------------------
// hrs_skid.sv : two-entry skid buffer with registered outputs
// ----------------------------------------------------------------------------

module hrs_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             in_accept;
  logic             out_load;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             skid_valid_next;

  assign in_accept = in_valid & in_ready;
  assign out_load  = out_ready | ~out_valid;

  // Skid entry
  // It fills when a word is accepted while the output stalls, and drains
  // into the output entry as soon as that one moves.
  always_comb begin
    skid_valid_next = skid_valid_q;
    if (out_load) begin
      skid_valid_next = 1'b0;
    end else if (in_accept) begin
      skid_valid_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
      in_ready     <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_next;
      in_ready     <= ~skid_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept && !out_load) begin
      skid_data_q <= in_data;
    end
  end

  // Output entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= skid_valid_q | in_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && skid_valid_q) begin
      out_data <= skid_data_q;
    end else if (out_load && in_accept) begin
      out_data <= in_data;
    end
  end

endmodule
