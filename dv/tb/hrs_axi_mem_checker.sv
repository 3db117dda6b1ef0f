// ----------------------------------------------------------------------------
// hrs_axi_mem_checker.sv : AXI4 write manager protocol assertions
// ----------------------------------------------------------------------------

module hrs_axi_mem_checker
  import hrs_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [AXI_ID_W-1:0]   m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0]            m_axi_awlen,
    input logic [2:0]            m_axi_awsize,
    input logic [1:0]            m_axi_awburst,
    input logic [3:0]            m_axi_awcache,
    input logic [2:0]            m_axi_awprot,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [1:0]            m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready
);

  localparam logic [2:0] SIZE_32_BYTES = 3'd5;
  localparam logic [1:0] BURST_INCR    = 2'b01;
  localparam logic [3:0] CACHE_MODIFY  = 4'b0011;
  localparam int         PAGE_BYTES    = 4096;
  localparam int         BEAT_BYTES    = AXI_DATA_W / 8;

  logic [AXI_ID_W+AXI_ADDR_W+8+3+2+4+3-1:0] aw_payload;
  logic [AXI_DATA_W+AXI_STRB_W:0]           w_payload;
  logic [13:0]                              burst_end;

  // The first edge of the simulation is not checked, see the port checker
  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  assign aw_payload = {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
                       m_axi_awcache, m_axi_awprot};
  assign w_payload  = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  assign burst_end  = {2'b0, m_axi_awaddr[11:0]} + 14'((int'(m_axi_awlen) + 1) * BEAT_BYTES);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_aw_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid)
    else $error("awvalid dropped before awready");

  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> $stable(aw_payload))
    else $error("AW payload changed while stalled");

  a_w_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid)
    else $error("wvalid dropped before wready");

  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> $stable(w_payload))
    else $error("W payload changed while stalled");

  a_b_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(m_axi_bresp))
    else $error("memory model dropped or changed a B response");

  // ==========================================================================
  // Burst shape
  // ==========================================================================

  a_awsize: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awsize == SIZE_32_BYTES)
    else $error("awsize %0d", $sampled(m_axi_awsize));

  a_awburst: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awburst == BURST_INCR)
    else $error("awburst %0d", $sampled(m_axi_awburst));

  a_awlen: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen <= 8'd15)
    else $error("awlen %0d", $sampled(m_axi_awlen));

  a_4k: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> burst_end <= 14'(PAGE_BYTES))
    else $error("burst at %08x, awlen %0d crosses 4 KB", $sampled(m_axi_awaddr),
                $sampled(m_axi_awlen));

  a_aligned: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awaddr[4:0] == 5'd0)
    else $error("burst address %08x not 32-byte aligned", $sampled(m_axi_awaddr));

  a_aw_fixed: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awcache == CACHE_MODIFY &&
                      m_axi_awprot == 3'b000)
    else $error("awid %0x awcache %0x awprot %0x", $sampled(m_axi_awid),
                $sampled(m_axi_awcache), $sampled(m_axi_awprot));

  a_wstrb: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> &m_axi_wstrb)
    else $error("wstrb %08x", $sampled(m_axi_wstrb));

  // ==========================================================================
  // Reset and unknown values
  // ==========================================================================

  a_reset_quiet: assert property (@(posedge clk)
    clocked && !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
    else $error("AXI valid or bready high in reset");

  a_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({m_axi_awvalid, m_axi_wvalid, m_axi_bready}))
    else $error("unknown AXI control");

  a_aw_known: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> !$isunknown(aw_payload))
    else $error("unknown AW payload");

  a_w_known: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> !$isunknown(w_payload))
    else $error("unknown W payload");

  // ==========================================================================
  // Write ordering
  // ==========================================================================

  // Addresses taken and W bursts completed since reset. Plain counts, so a
  // W burst that runs ahead of its address shows as a negative backlog.
  int          aw_taken_q;
  int          w_bursts_q;
  logic        w_open_q;
  logic        aw_taken;
  logic        w_taken;

  assign aw_taken = m_axi_awvalid && m_axi_awready;
  assign w_taken  = m_axi_wvalid && m_axi_wready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken_q <= 0;
      w_bursts_q <= 0;
      w_open_q   <= 1'b0;
    end else begin
      if (aw_taken) aw_taken_q <= aw_taken_q + 1;
      if (w_taken) begin
        w_open_q <= !m_axi_wlast;
        if (m_axi_wlast) w_bursts_q <= w_bursts_q + 1;
      end
    end
  end

  // W data of a burst is offered once its address is offered. Both channels
  // are in order, so with no accepted address waiting the address shown now
  // is that of the W burst. W never waits for AWREADY, as AXI4 requires.
  a_w_after_aw: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> aw_taken_q > w_bursts_q || m_axi_awvalid)
    else $error("wvalid with no address offered (%0d AW, %0d W bursts, %s)",
                $sampled(aw_taken_q), $sampled(w_bursts_q),
                $sformatf("awvalid %0b awready %0b wready %0b", $sampled(m_axi_awvalid),
                          $sampled(m_axi_awready), $sampled(m_axi_wready)));

  // ==========================================================================
  // Coverage
  // ==========================================================================

  // Random stalls do not hold both channels this long, only a HOLD window does
  localparam int HOLD_CYCLES = 1000;

  logic        burst_open;
  int unsigned ready_low_cycles;

  assign burst_open = w_open_q || aw_taken_q != w_bursts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_low_cycles <= 0;
    end else begin
      if (m_axi_awready || m_axi_wready) ready_low_cycles <= 0;
      else if (ready_low_cycles < HOLD_CYCLES) ready_low_cycles <= ready_low_cycles + 1;
    end
  end

  // W beat taken ahead of its address
  c_w_ahead: cover property (@(posedge clk) disable iff (!rst_n)
    w_taken && aw_taken_q == w_bursts_q && !aw_taken);

  c_end_at_4k: cover property (@(posedge clk) disable iff (!rst_n)
    aw_taken && burst_end == 14'(PAGE_BYTES));

  c_hold: cover property (@(posedge clk) disable iff (!rst_n)
    ready_low_cycles == HOLD_CYCLES && (m_axi_awvalid || m_axi_wvalid));

  // Reset arriving in traffic
  c_reset_in_burst: cover property (@(posedge clk)
    clocked && $fell(rst_n) && $past(burst_open));

  c_reset_bvalid_waiting: cover property (@(posedge clk)
    clocked && $fell(rst_n) && $past(m_axi_bvalid));

endmodule

bind hrs_axi_mem hrs_axi_mem_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
