// ----------------------------------------------------------------------------
// hrs_reset_sync.sv : reset synchronizer, asynchronous assert
// ----------------------------------------------------------------------------

module hrs_reset_sync (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  logic rst_meta_n;

  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      rst_meta_n <= 1'b0;
      rst_sync_n <= 1'b0;
    end else begin
      rst_meta_n <= 1'b1;
      rst_sync_n <= rst_meta_n;
    end
  end

endmodule
