// ----------------------------------------------------------------------------
// hrs_macro_sp.sv : one-port macro picked by shape number
// ----------------------------------------------------------------------------

module hrs_macro_sp
  import hrs_macro_pkg::*;
#(
    parameter int SHAPE = 0
) (
    input  logic                               clk,
    input  logic                               macro_ce,
    input  logic                               macro_we,
    input  logic [$clog2(sp_depth(SHAPE))-1:0] macro_addr,
    input  logic [        sp_width(SHAPE)-1:0] macro_wdata,
    output logic [        sp_width(SHAPE)-1:0] macro_rdata
);

  generate
    case (SHAPE)
      0: begin : g_shape
        fakeram7_2048x39 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      1: begin : g_shape
        fakeram7_256x256 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      2: begin : g_shape
        fakeram7_256x32 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      3: begin : g_shape
        fakeram7_256x34 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      4: begin : g_shape
        fakeram7_128x64 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      5: begin : g_shape
        fakeram7_64x256 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      6: begin : g_shape
        fakeram7_64x21 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      7: begin : g_shape
        fakeram7_64x25 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      8: begin : g_shape
        fakeram7_64x28 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      9: begin : g_shape
        fakeram_256x128 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      10: begin : g_shape
        fakeram_256x64 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      11: begin : g_shape
        fakeram_512x8 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      12: begin : g_shape
        fakeram_32x46 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      13: begin : g_shape
        fakeram_64x20 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      14: begin : g_shape
        fakeram_64x22 macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (macro_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      default:
      begin : g_shape
        $error("hrs_macro_sp: no one-port macro has shape number %0d", SHAPE);
      end
    endcase
  endgenerate

endmodule
