// ----------------------------------------------------------------------------
// hrs_top_shell.sv : hrs_top ports around the synthesized netlist
// ----------------------------------------------------------------------------

// The gate-level runs rename the netlist's top to hrs_top_netlist, and this
// module takes the name hrs_top, so that a testbench instantiates the
// netlist as it does the RTL. The netlist has its build fixed, so the
// parameters must match the build that HRS_SMALL selects.
module hrs_top
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_STREAMS  = 4,
    parameter int N_LANES    = 2,
    parameter int LOG2_NMAX  = 11
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [   N_STREAMS-1:0]                  s_axis_tvalid,
    output logic [   N_STREAMS-1:0]                  s_axis_tready,
    input  logic [   N_STREAMS-1:0][AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [   N_STREAMS-1:0]                  s_axis_tlast,
    input  logic                                     seq_frame_pulse,
    input  logic                                     seq_chirp_pulse,
    input  logic [   PROFILE_W-1:0]                  seq_profile,
    input  logic                                     apb_psel,
    input  logic                                     apb_penable,
    input  logic                                     apb_pwrite,
    input  logic [  APB_ADDR_W-1:0]                  apb_paddr,
    input  logic [  APB_DATA_W-1:0]                  apb_pwdata,
    input  logic [APB_DATA_W/8-1:0]                  apb_pstrb,
    input  logic [             2:0]                  apb_pprot,
    output logic [  APB_DATA_W-1:0]                  apb_prdata,
    output logic                                     apb_pready,
    output logic                                     apb_pslverr,
    output logic [    AXI_ID_W-1:0]                  m_axi_awid,
    output logic [  AXI_ADDR_W-1:0]                  m_axi_awaddr,
    output logic [             7:0]                  m_axi_awlen,
    output logic [             2:0]                  m_axi_awsize,
    output logic [             1:0]                  m_axi_awburst,
    output logic [             3:0]                  m_axi_awcache,
    output logic [             2:0]                  m_axi_awprot,
    output logic                                     m_axi_awvalid,
    input  logic                                     m_axi_awready,
    output logic [  AXI_DATA_W-1:0]                  m_axi_wdata,
    output logic [  AXI_STRB_W-1:0]                  m_axi_wstrb,
    output logic                                     m_axi_wlast,
    output logic                                     m_axi_wvalid,
    input  logic                                     m_axi_wready,
    input  logic [    AXI_ID_W-1:0]                  m_axi_bid,
    input  logic [             1:0]                  m_axi_bresp,
    input  logic                                     m_axi_bvalid,
    output logic                                     m_axi_bready,
    output logic                                     irq,
    output logic                                     frame_done_valid,
    output logic [            31:0]                  frame_done_number,
    output logic                                     active
);

  // ==========================================================================
  // Build of the netlist
  // ==========================================================================

`ifdef HRS_SMALL
  localparam int NETLIST_CHANNELS = 4;
  localparam int NETLIST_STREAMS = 1;
  localparam int NETLIST_LANES = 1;
  localparam int NETLIST_LOG2_NMAX = 10;
`else
  localparam int NETLIST_CHANNELS = 16;
  localparam int NETLIST_STREAMS = 4;
  localparam int NETLIST_LANES = 2;
  localparam int NETLIST_LOG2_NMAX = 11;
`endif

  if (N_CHANNELS != NETLIST_CHANNELS || N_STREAMS != NETLIST_STREAMS ||
      N_LANES != NETLIST_LANES || LOG2_NMAX != NETLIST_LOG2_NMAX) begin : g_bad_build
    $fatal(1, "the parameters do not match the build of the netlist");
  end

  // ==========================================================================
  // Netlist
  // ==========================================================================

  hrs_top_netlist u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tlast     (s_axis_tlast),
      .seq_frame_pulse  (seq_frame_pulse),
      .seq_chirp_pulse  (seq_chirp_pulse),
      .seq_profile      (seq_profile),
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
      .irq              (irq),
      .frame_done_valid (frame_done_valid),
      .frame_done_number(frame_done_number),
      .active           (active)
  );

endmodule
