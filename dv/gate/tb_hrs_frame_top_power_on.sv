// ----------------------------------------------------------------------------
// tb_hrs_frame_top_power_on.sv : frame netlist leaves reset from unknown state
// ----------------------------------------------------------------------------

module tb_hrs_frame_top_power_on
  import hrs_frame_pkg::*;
#(
`ifdef HRS_SMALL
    parameter bit SMALL = 1'b1
`else
    parameter bit SMALL = 1'b0
`endif
);

  timeunit 1ns; timeprecision 1ps;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int N_CHANNELS = SMALL ? 4 : 16;
  localparam int N_LANES = SMALL ? 1 : 2;

  localparam int CONTROLS_W = 8;

  localparam int REG_ADDR_W = FP_APB_ADDR_W;
  localparam int REG_DATA_W = FP_APB_DATA_W;
  localparam int WIDEST_W = FP_AXI_DATA_W;

  // ==========================================================================
  // Clock and design
  // ==========================================================================

  logic                       clk = 1'b0;
  logic                       clock_on = 1'b0;
  logic                       rst_n;
  logic                       range_done_valid;
  logic [               31:0] range_done_number;
  logic                       range_active;
  logic                       apb_psel;
  logic                       apb_penable;
  logic                       apb_pwrite;
  logic [  FP_APB_ADDR_W-1:0] apb_paddr;
  logic [  FP_APB_DATA_W-1:0] apb_pwdata;
  logic [FP_APB_DATA_W/8-1:0] apb_pstrb;
  logic [                2:0] apb_pprot;
  logic [  FP_APB_DATA_W-1:0] apb_prdata;
  logic                       apb_pready;
  logic                       apb_pslverr;
  logic [    FP_AXI_ID_W-1:0] m_axi_arid;
  logic [  FP_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [                7:0] m_axi_arlen;
  logic [                2:0] m_axi_arsize;
  logic [                1:0] m_axi_arburst;
  logic [                3:0] m_axi_arcache;
  logic [                2:0] m_axi_arprot;
  logic                       m_axi_arvalid;
  logic                       m_axi_arready;
  logic [    FP_AXI_ID_W-1:0] m_axi_rid;
  logic [  FP_AXI_DATA_W-1:0] m_axi_rdata;
  logic [                1:0] m_axi_rresp;
  logic                       m_axi_rlast;
  logic                       m_axi_rvalid;
  logic                       m_axi_rready;
  logic [    FP_AXI_ID_W-1:0] m_axi_awid;
  logic [  FP_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [                7:0] m_axi_awlen;
  logic [                2:0] m_axi_awsize;
  logic [                1:0] m_axi_awburst;
  logic [                3:0] m_axi_awcache;
  logic [                2:0] m_axi_awprot;
  logic                       m_axi_awvalid;
  logic                       m_axi_awready;
  logic [  FP_AXI_DATA_W-1:0] m_axi_wdata;
  logic [FP_AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                       m_axi_wlast;
  logic                       m_axi_wvalid;
  logic                       m_axi_wready;
  logic [    FP_AXI_ID_W-1:0] m_axi_bid;
  logic [                1:0] m_axi_bresp;
  logic                       m_axi_bvalid;
  logic                       m_axi_bready;
  logic                       irq;

  hrs_frame_top #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) u_dut (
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

  // Clock, checks, register access and program
`include "hrs_power_on_program.svh"

  // ==========================================================================
  // Outputs
  // ==========================================================================

  function automatic logic [CONTROLS_W-1:0] controls();
    return {
      m_axi_arvalid,
      m_axi_rready,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_bready,
      apb_pready,
      apb_pslverr,
      irq
    };
  endfunction

  function automatic string control_text();
    return $sformatf(
        "arvalid %b rready %b awvalid %b wvalid %b bready %b pready %b pslverr %b irq %b",
        m_axi_arvalid,
        m_axi_rready,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        apb_pready,
        apb_pslverr,
        irq
    );
  endfunction

  function automatic bit at_reset_values();
    return m_axi_arvalid === 1'b0 && m_axi_rready === 1'b0 && m_axi_awvalid === 1'b0 &&
           m_axi_wvalid === 1'b0 && m_axi_bready === 1'b0 && apb_pready === 1'b0 &&
           irq === 1'b0;
  endfunction

  function automatic int wait_limit(input bit write, input logic [REG_ADDR_W-1:0] addr);
    return 0;
  endfunction

  task automatic report_data_outputs();
    $display("NOTE: unknown bits at the end: prdata %0d araddr %0d awaddr %0d wdata %0d",
             unknown_bits(apb_prdata), unknown_bits(m_axi_araddr), unknown_bits(m_axi_awaddr),
             unknown_bits(m_axi_wdata));
  endtask

  // Out of reset, no request or irq is raised without a job, and both
  // responses are taken once the settling edges have passed.
  int release_edges = 0;

  always @(posedge clk) begin
    release_edges = in_reset ? 0 : release_edges + 1;
    #(PERIOD / 4);
    if (checking && !in_reset) begin
      if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || irq !== 1'b0)
        fail($sformatf("request or irq with no job after reset: %s", control_text()));
      if (release_edges > SETTLE_CYCLES && (m_axi_rready !== 1'b1 || m_axi_bready !== 1'b1))
        fail($sformatf("read or write response not taken out of reset: %s", control_text()));
    end
  end

  // ==========================================================================
  // Inputs
  // ==========================================================================

  // Inputs that no valid qualifies are left unknown, as a neighbour may
  // drive anything there.
  task automatic drive_idle();
    range_done_valid  = 1'b0;
    range_done_number = 'x;
    range_active      = 1'b1;
    m_axi_arready     = 1'b1;
    m_axi_rvalid      = 1'b0;
    m_axi_rid         = 'x;
    m_axi_rdata       = 'x;
    m_axi_rresp       = 'x;
    m_axi_rlast       = 'x;
    m_axi_awready     = 1'b1;
    m_axi_wready      = 1'b1;
    m_axi_bvalid      = 1'b0;
    m_axi_bid         = 'x;
    m_axi_bresp       = 'x;
    apb_idle();
  endtask

endmodule
