// ----------------------------------------------------------------------------
// hrs_frame_port_checker.sv : bus rules at the frame processor ports
// ----------------------------------------------------------------------------

module hrs_frame_port_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic [ 31:0] apb_prdata,
    input logic         apb_pready,
    input logic         apb_pslverr,
    input logic [  3:0] m_axi_arid,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic         irq
);

  localparam logic [2:0] SIZE_32_BYTES = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int MAX_LEN = 15;
  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = 32;
  localparam int MAX_READS = 64;
  localparam int MAX_WRITES = 8;

  // The block leaves reset on the second rising edge after rst_n rises, so
  // a flop output first changes after the third. The APB access phase may
  // be answered combinationally from the second.
  localparam int RELEASE_EDGES = 2;
  localparam int READY_EDGES = 3;

  // Burst lengths of accepted addresses whose W data has not ended
  localparam int LENGTH_SLOTS = 16;
  localparam int SLOT_W = $clog2(LENGTH_SLOTS);

  // ==========================================================================
  // Reset age
  // ==========================================================================

  // The first edge of the simulation is not judged: a reset synchronizer
  // that starts at zero gives the flops behind it no reset edge, so they
  // keep their start values until that edge.
  logic clocked = 1'b0;
  int   released_edges = 0;
  logic in_reset;
  logic ready_due;

  always @(posedge clk) clocked <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_edges <= 0;
    else if (released_edges < READY_EDGES) released_edges <= released_edges + 1;
  end

  assign in_reset  = clocked && (!rst_n || released_edges < RELEASE_EDGES);
  assign ready_due = clocked && rst_n && released_edges >= READY_EDGES;

  // ==========================================================================
  // Counts
  // ==========================================================================

  logic       ar_taken;
  logic       r_last_taken;
  logic       aw_taken;
  logic       w_taken;
  logic       b_taken;
  int         reads_open;
  int         addresses_taken;
  int         data_bursts_started;
  int         data_bursts_done;
  int         responses_taken;
  int         beat_number;
  logic       w_open;
  logic [7:0] lengths             [LENGTH_SLOTS];
  logic       head_known;
  logic [7:0] head_length;
  logic [7:0] w_length;
  logic       w_length_known;
  logic       w_first_beat;
  int         writes_open;

  assign ar_taken     = m_axi_arvalid && m_axi_arready;
  assign r_last_taken = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_taken     = m_axi_awvalid && m_axi_awready;
  assign w_taken      = m_axi_wvalid && m_axi_wready;
  assign b_taken      = m_axi_bvalid && m_axi_bready;

  // The W burst under way belongs to address number data_bursts_done. Its
  // length is kept in a flop once that address is taken, and read from the
  // AW channel while it is offered. The slot is cut from the count as an
  // unsigned value, because a size cast of an int stays signed, and in four
  // states slots 8 to 15 would then be negative indices, out of range.
  always @(posedge clk or negedge rst_n) begin
    int done_next;
    int taken_next;
    if (!rst_n) begin
      reads_open          <= 0;
      addresses_taken     <= 0;
      data_bursts_started <= 0;
      data_bursts_done    <= 0;
      responses_taken     <= 0;
      beat_number         <= 0;
      w_open              <= 1'b0;
      head_known          <= 1'b0;
      head_length         <= '0;
    end else begin
      done_next  = data_bursts_done + int'(w_taken && m_axi_wlast);
      taken_next = addresses_taken + int'(aw_taken);
      reads_open <= reads_open + int'(ar_taken) - int'(r_last_taken);
      if (aw_taken) lengths[SLOT_W'(unsigned'(addresses_taken))] <= m_axi_awlen;
      addresses_taken <= taken_next;
      if (w_taken) begin
        if (!w_open) data_bursts_started <= data_bursts_started + 1;
        w_open      <= !m_axi_wlast;
        beat_number <= m_axi_wlast ? 0 : beat_number + 1;
      end
      data_bursts_done <= done_next;
      if (b_taken) responses_taken <= responses_taken + 1;
      head_known <= done_next < taken_next;
      if (aw_taken && done_next == addresses_taken) head_length <= m_axi_awlen;
      else head_length <= lengths[SLOT_W'(unsigned'(done_next))];
    end
  end

  assign w_length_known = head_known || m_axi_awvalid;
  assign w_length = head_known ? head_length : m_axi_awlen;
  assign w_first_beat = !w_open;
  assign writes_open = (addresses_taken > data_bursts_started ? addresses_taken :
                        data_bursts_started) - responses_taken;

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_quiet_in_reset :
  assert property (@(posedge clk)
    in_reset |-> !m_axi_arvalid && !m_axi_rready && !m_axi_awvalid && !m_axi_wvalid &&
        !m_axi_bready && !apb_pready && !irq)
  else
    $error(
        "arvalid %0b rready %0b awvalid %0b wvalid %0b bready %0b pready %0b irq %0b in reset",
        $sampled(
            m_axi_arvalid
        ),
        $sampled(
            m_axi_rready
        ),
        $sampled(
            m_axi_awvalid
        ),
        $sampled(
            m_axi_wvalid
        ),
        $sampled(
            m_axi_bready
        ),
        $sampled(
            apb_pready
        ),
        $sampled(
            irq
        )
    );

  a_ready_out_of_reset :
  assert property (@(posedge clk) ready_due |-> m_axi_rready && m_axi_bready)
  else $error("rready %0b bready %0b out of reset", $sampled(m_axi_rready), $sampled(m_axi_bready));

  a_known :
  assert property (@(posedge clk) clocked && !in_reset |-> !$isunknown(
      {m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq}
  ))
  else $error("unknown AXI control or irq");

  // ==========================================================================
  // APB4
  // ==========================================================================

  a_apb_known :
  assert property (@(posedge clk) clocked && !in_reset && apb_psel && apb_penable |-> !$isunknown(
      apb_pready
  ) && (!apb_pready || !$isunknown(
      {apb_pslverr, apb_prdata}
  )))
  else $error("unknown pready, pslverr or prdata in an access phase");

  a_apb_no_wait :
  assert property (@(posedge clk) ready_due && apb_psel && apb_penable |-> apb_pready)
  else $error("pready low in an access phase");

  // ==========================================================================
  // AXI4 read
  // ==========================================================================

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
        $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
                 m_axi_arcache, m_axi_arprot}
  ))
  else $error("AR dropped or changed while waiting");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen <= 8'(MAX_LEN) && m_axi_arsize == SIZE_32_BYTES &&
        m_axi_arburst == BURST_INCR && m_axi_arid == '0 && m_axi_arcache == '0 &&
        m_axi_arprot == '0 && m_axi_araddr[4:0] == '0)
  else
    $error(
        "AR %08x len %0d size %0d burst %0d id %0d cache %0d prot %0d",
        $sampled(
            m_axi_araddr
        ),
        $sampled(
            m_axi_arlen
        ),
        $sampled(
            m_axi_arsize
        ),
        $sampled(
            m_axi_arburst
        ),
        $sampled(
            m_axi_arid
        ),
        $sampled(
            m_axi_arcache
        ),
        $sampled(
            m_axi_arprot
        )
    );

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else
    $error(
        "read burst at %08x, arlen %0d crosses 4 KB", $sampled(m_axi_araddr), $sampled(m_axi_arlen)
    );

  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !$isunknown(
      {m_axi_araddr, m_axi_arlen}
  ))
  else $error("unknown AR payload");

  a_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= MAX_READS)
  else $error("%0d read bursts outstanding", $sampled(reads_open));

  // ==========================================================================
  // AXI4 write
  // ==========================================================================

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
        $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
                 m_axi_awcache, m_axi_awprot}
  ))
  else $error("AW dropped or changed while waiting");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen <= 8'(MAX_LEN) && m_axi_awsize == SIZE_32_BYTES &&
        m_axi_awburst == BURST_INCR && m_axi_awid == '0 && m_axi_awcache == '0 &&
        m_axi_awprot == '0 && m_axi_awaddr[4:0] == '0)
  else
    $error(
        "AW %08x len %0d size %0d burst %0d id %0d cache %0d prot %0d",
        $sampled(
            m_axi_awaddr
        ),
        $sampled(
            m_axi_awlen
        ),
        $sampled(
            m_axi_awsize
        ),
        $sampled(
            m_axi_awburst
        ),
        $sampled(
            m_axi_awid
        ),
        $sampled(
            m_axi_awcache
        ),
        $sampled(
            m_axi_awprot
        )
    );

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else
    $error(
        "write burst at %08x, awlen %0d crosses 4 KB", $sampled(m_axi_awaddr), $sampled(m_axi_awlen)
    );

  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !$isunknown(
      {m_axi_awaddr, m_axi_awlen}
  ))
  else $error("unknown AW payload");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
        $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W dropped or changed while waiting");

  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> !$isunknown(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("unknown W payload");

  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("wstrb %08x", $sampled(m_axi_wstrb));

  // W data of a burst comes from the cycle its address is offered, never
  // earlier and never held back for AWREADY
  a_w_has_address :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_length_known)
  else
    $error(
        "W beat with no address offered (%0d addresses, %0d W bursts)",
        $sampled(
            addresses_taken
        ),
        $sampled(
            data_bursts_done
        )
    );

  a_w_with_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && data_bursts_done == addresses_taken && !w_open |-> m_axi_wvalid)
  else $error("address %08x offered without its W data", $sampled(m_axi_awaddr));

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && w_length_known |-> m_axi_wlast == (beat_number == int'(w_length)))
  else
    $error(
        "wlast %0b on beat %0d of a burst with awlen %0d",
        $sampled(
            m_axi_wlast
        ),
        $sampled(
            beat_number
        ),
        $sampled(
            w_length
        )
    );

  a_writes_open :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= MAX_WRITES)
  else $error("%0d write bursts outstanding", $sampled(writes_open));

  a_lengths_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    addresses_taken - data_bursts_done < LENGTH_SLOTS)
  else
    $error(
        "%0d addresses ahead of their W data",
        $sampled(
            addresses_taken
        ) - $sampled(
            data_bursts_done
        )
    );

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_w_before_aw_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
    w_taken && w_first_beat && data_bursts_done == addresses_taken && !aw_taken);

  c_reads_full :
  cover property (@(posedge clk) disable iff (!rst_n) reads_open == MAX_READS);

  c_writes_full :
  cover property (@(posedge clk) disable iff (!rst_n) writes_open == MAX_WRITES);

  c_read_at_4k :
  cover property (@(posedge clk) disable iff (!rst_n)
    ar_taken && int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BEAT_BYTES == PAGE_BYTES);

  c_write_at_4k :
  cover property (@(posedge clk) disable iff (!rst_n)
    aw_taken && int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * BEAT_BYTES == PAGE_BYTES);

  c_reset_reads_open :
  cover property (@(posedge clk) clocked && $fell(rst_n) && $past(reads_open > 0));

  c_reset_writes_open :
  cover property (@(posedge clk) clocked && $fell(rst_n) && $past(writes_open > 0));

  // Taken in a flop, whose right-hand side holds the values before the edge
  // in every simulator, where a sampled function of rst_n did not
  logic access_after_reset_q = 1'b0;

  always @(posedge clk) access_after_reset_q <= clocked && rst_n && released_edges == 0 && apb_psel;

  c_access_after_reset :
  cover property (@(posedge clk) access_after_reset_q);

endmodule

bind hrs_frame_top hrs_frame_port_checker u_port_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_prdata   (apb_prdata),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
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
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .irq          (irq)
);
