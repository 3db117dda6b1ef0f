// ----------------------------------------------------------------------------
// hrs_fft_tag_delay.sv : short shift register for sample tags
// ----------------------------------------------------------------------------

module hrs_fft_tag_delay #(
    parameter int DELAY = 2,
    parameter int WIDTH = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             be_en,
    input  logic [WIDTH-1:0] tag_in,
    output logic [WIDTH-1:0] tag_out
);

  logic [WIDTH-1:0] tag_q[DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DELAY; i++) begin
        tag_q[i] <= '0;
      end
    end else if (be_en) begin
      tag_q[0] <= tag_in;
      for (int i = 1; i < DELAY; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  assign tag_out = tag_q[DELAY-1];

  // Elaboration checks
  if (DELAY < 1) begin : g_bad_delay
    $error("hrs_fft_tag_delay: DELAY must be at least 1");
  end

endmodule
