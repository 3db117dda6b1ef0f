// ----------------------------------------------------------------------------
// hrs_frame_top_shell.sv : hrs_frame_top ports around the synthesized netlist
// ----------------------------------------------------------------------------

// The gate-level runs rename the netlist's top to hrs_frame_top_netlist, and
// this module takes the name hrs_frame_top, so that a testbench instantiates
// the netlist as it does the RTL. The netlist has its build fixed, so the
// parameters must match the build that HRS_SMALL selects.
module hrs_frame_top
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Range processor
    input  logic                       range_done_valid,
    input  logic [               31:0] range_done_number,
    input  logic                       range_active,
    // APB4 subordinate
    input  logic                       apb_psel,
    input  logic                       apb_penable,
    input  logic                       apb_pwrite,
    input  logic [  FP_APB_ADDR_W-1:0] apb_paddr,
    input  logic [  FP_APB_DATA_W-1:0] apb_pwdata,
    input  logic [FP_APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [                2:0] apb_pprot,
    output logic [  FP_APB_DATA_W-1:0] apb_prdata,
    output logic                       apb_pready,
    output logic                       apb_pslverr,
    // AXI4 read manager
    output logic [    FP_AXI_ID_W-1:0] m_axi_arid,
    output logic [  FP_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [                7:0] m_axi_arlen,
    output logic [                2:0] m_axi_arsize,
    output logic [                1:0] m_axi_arburst,
    output logic [                3:0] m_axi_arcache,
    output logic [                2:0] m_axi_arprot,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    input  logic [    FP_AXI_ID_W-1:0] m_axi_rid,
    input  logic [  FP_AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [                1:0] m_axi_rresp,
    input  logic                       m_axi_rlast,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,
    // AXI4 write manager
    output logic [    FP_AXI_ID_W-1:0] m_axi_awid,
    output logic [  FP_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [                7:0] m_axi_awlen,
    output logic [                2:0] m_axi_awsize,
    output logic [                1:0] m_axi_awburst,
    output logic [                3:0] m_axi_awcache,
    output logic [                2:0] m_axi_awprot,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic [  FP_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [FP_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic [    FP_AXI_ID_W-1:0] m_axi_bid,
    input  logic [                1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    // Interrupt
    output logic                       irq
);

  // ==========================================================================
  // Build of the netlist
  // ==========================================================================

`ifdef HRS_SMALL
  localparam int NETLIST_CHANNELS = 4;
  localparam int NETLIST_LANES = 1;
`else
  localparam int NETLIST_CHANNELS = 16;
  localparam int NETLIST_LANES = 2;
`endif

  if (N_CHANNELS != NETLIST_CHANNELS || N_LANES != NETLIST_LANES) begin : g_bad_build
    $fatal(1, "the parameters do not match the build of the netlist");
  end

  // ==========================================================================
  // Netlist
  // ==========================================================================

  hrs_frame_top_netlist u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .range_done_valid (range_done_valid),
      .range_done_number(range_done_number),
      .range_active     (range_active),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .irq              (irq)
  );

endmodule
