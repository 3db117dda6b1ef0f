// ----------------------------------------------------------------------------
// hrs_macro_rf.sv : register file picked by shape number
// ----------------------------------------------------------------------------

module hrs_macro_rf
  import hrs_macro_pkg::*;
#(
    parameter int SHAPE = 0
) (
    input  logic                               clk,
    input  logic                               macro_rd_en,
    input  logic [$clog2(rf_depth(SHAPE))-1:0] macro_rd_addr,
    output logic [        rf_width(SHAPE)-1:0] macro_rd_data,
    input  logic                               macro_wr_en,
    input  logic [$clog2(rf_depth(SHAPE))-1:0] macro_wr_addr,
    input  logic [        rf_width(SHAPE)-1:0] macro_wr_data
);

  generate
    case (SHAPE)
      0: begin : g_shape
        fakeregfile_128x64 macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (macro_rd_en),
            .raddr_in (macro_rd_addr),
            .wen_in   (macro_wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data),
            .wmask_in ('1),
            .rdata_out(macro_rd_data)
        );
      end
      1: begin : g_shape
        fakeregfile_64x64 macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (macro_rd_en),
            .raddr_in (macro_rd_addr),
            .wen_in   (macro_wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data),
            .wmask_in ('1),
            .rdata_out(macro_rd_data)
        );
      end
      2: begin : g_shape
        fakeregfile_32x46 macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (macro_rd_en),
            .raddr_in (macro_rd_addr),
            .wen_in   (macro_wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data),
            .wmask_in ('1),
            .rdata_out(macro_rd_data)
        );
      end
      default:
      begin : g_shape
        $error("hrs_macro_rf: no register file has shape number %0d", SHAPE);
      end
    endcase
  endgenerate

endmodule
