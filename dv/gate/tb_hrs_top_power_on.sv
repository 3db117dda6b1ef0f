// ----------------------------------------------------------------------------
// tb_hrs_top_power_on.sv : top netlist leaves reset from unknown state
// ----------------------------------------------------------------------------

module tb_hrs_top_power_on
  import hrs_pkg::*;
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
  localparam int N_STREAMS = SMALL ? 1 : 4;
  localparam int N_LANES = SMALL ? 1 : 2;
  localparam int LOG2_NMAX = SMALL ? 10 : 11;

  localparam int CONTROLS_W = N_STREAMS + 8;
  localparam logic [APB_ADDR_W-1:0] BASIS_DATA = 12'h07C;

  localparam int REG_ADDR_W = APB_ADDR_W;
  localparam int REG_DATA_W = APB_DATA_W;
  localparam int WIDEST_W = AXI_DATA_W;

  // ==========================================================================
  // Clock and design
  // ==========================================================================

  logic                                   clk = 1'b0;
  logic                                   clock_on = 1'b0;
  logic                                   rst_n;
  logic [ N_STREAMS-1:0]                  s_axis_tvalid;
  logic [ N_STREAMS-1:0]                  s_axis_tready;
  logic [ N_STREAMS-1:0][AXIS_DATA_W-1:0] s_axis_tdata;
  logic [ N_STREAMS-1:0]                  s_axis_tlast;
  logic                                   seq_frame_pulse;
  logic                                   seq_chirp_pulse;
  logic [ PROFILE_W-1:0]                  seq_profile;
  logic                                   apb_psel;
  logic                                   apb_penable;
  logic                                   apb_pwrite;
  logic [APB_ADDR_W-1:0]                  apb_paddr;
  logic [APB_DATA_W-1:0]                  apb_pwdata;
  logic [           3:0]                  apb_pstrb;
  logic [           2:0]                  apb_pprot;
  logic [APB_DATA_W-1:0]                  apb_prdata;
  logic                                   apb_pready;
  logic                                   apb_pslverr;
  logic [  AXI_ID_W-1:0]                  m_axi_awid;
  logic [AXI_ADDR_W-1:0]                  m_axi_awaddr;
  logic [           7:0]                  m_axi_awlen;
  logic [           2:0]                  m_axi_awsize;
  logic [           1:0]                  m_axi_awburst;
  logic [           3:0]                  m_axi_awcache;
  logic [           2:0]                  m_axi_awprot;
  logic                                   m_axi_awvalid;
  logic                                   m_axi_awready;
  logic [AXI_DATA_W-1:0]                  m_axi_wdata;
  logic [AXI_STRB_W-1:0]                  m_axi_wstrb;
  logic                                   m_axi_wlast;
  logic                                   m_axi_wvalid;
  logic                                   m_axi_wready;
  logic [  AXI_ID_W-1:0]                  m_axi_bid;
  logic [           1:0]                  m_axi_bresp;
  logic                                   m_axi_bvalid;
  logic                                   m_axi_bready;
  logic                                   irq;
  logic                                   frame_done_valid;
  logic [          31:0]                  frame_done_number;
  logic                                   active;

  hrs_top #(
      .N_CHANNELS(N_CHANNELS),
      .N_STREAMS (N_STREAMS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX)
  ) u_dut (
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

  // Clock, checks, register access and program
`include "hrs_power_on_program.svh"

  // ==========================================================================
  // Outputs
  // ==========================================================================

  function automatic logic [CONTROLS_W-1:0] controls();
    return {s_axis_tready, apb_pready, apb_pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq,
            frame_done_valid, active};
  endfunction

  function automatic string control_text();
    return $sformatf(
        "tready %b pready %b pslverr %b awvalid %b wvalid %b bready %b irq %b done %b active %b",
        s_axis_tready,
        apb_pready,
        apb_pslverr,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        irq,
        frame_done_valid,
        active
    );
  endfunction

  function automatic bit at_reset_values();
    return s_axis_tready === '0 && apb_pready === 1'b0 && m_axi_awvalid === 1'b0 &&
           m_axi_wvalid === 1'b0 && m_axi_bready === 1'b0 && irq === 1'b0 &&
           frame_done_valid === 1'b0 && active === 1'b0;
  endfunction

  // A read of BASIS_DATA may take one wait state
  function automatic int wait_limit(input bit write, input logic [REG_ADDR_W-1:0] addr);
    return (!write && addr == BASIS_DATA) ? 1 : 0;
  endfunction

  task automatic report_data_outputs();
    $display("NOTE: unknown bits at the end: prdata %0d awid %0d awaddr %0d awlen %0d %s %0d",
             unknown_bits(apb_prdata), unknown_bits(m_axi_awid), unknown_bits(m_axi_awaddr),
             unknown_bits(m_axi_awlen), "attributes", unknown_bits({m_axi_awsize, m_axi_awburst,
                                                                    m_axi_awcache, m_axi_awprot}));
    $display("NOTE: unknown bits at the end: wdata %0d wstrb %0d wlast %0d", unknown_bits(
             m_axi_wdata), unknown_bits(m_axi_wstrb), unknown_bits(m_axi_wlast));
    $display("NOTE: unknown bits at the end: frame number %0d", unknown_bits(frame_done_number));
  endtask

  // ==========================================================================
  // Inputs
  // ==========================================================================

  // Inputs that no valid qualifies are left unknown, as a neighbour may
  // drive anything there.
  task automatic drive_idle();
    s_axis_tvalid   = '0;
    s_axis_tdata    = 'x;
    s_axis_tlast    = 'x;
    seq_frame_pulse = 1'b0;
    seq_chirp_pulse = 1'b0;
    seq_profile     = 'x;
    m_axi_awready   = 1'b1;
    m_axi_wready    = 1'b1;
    m_axi_bvalid    = 1'b0;
    m_axi_bid       = 'x;
    m_axi_bresp     = 'x;
    apb_idle();
  endtask

endmodule
