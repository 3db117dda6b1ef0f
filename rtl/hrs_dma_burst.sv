// ----------------------------------------------------------------------------
// hrs_dma_burst.sv : burst issue, write data and responses
// ----------------------------------------------------------------------------

module hrs_dma_burst
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter int LOG2_NMAX = 11,
    parameter int FRAME_W   = 3,
    parameter int BURST_W   = 46
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Lanes
    input  logic      [   N_LANES-1:0]                        lane_burst_push,
    input  logic      [   N_LANES-1:0][     BURST_W-1:0]      lane_burst_data,
    input  logic      [   N_LANES-1:0]                        lane_burst_empty,
    output logic      [   N_LANES-1:0]                        lane_burst_pop,
    input  logic      [   N_LANES-1:0][  AXI_DATA_W-1:0]      lane_beat_data,
    input  logic      [   N_LANES-1:0]                        lane_beat_empty,
    output logic      [   N_LANES-1:0]                        lane_beat_pop,
    // Headers
    input  logic                                              header_push,
    input  logic      [AXI_ADDR_W-1:0]                        header_addr,
    input  logic      [    SLOT_W-1:0]                        header_slot,
    input  logic      [   FRAME_W-1:0]                        header_frame_index,
    input  logic      [          11:0]                        header_chirp,
    input  logic      [   N_SLOTS-1:0][      W_PEAK-1:0]      header_peak_bits,
    input  hrs_slot_t [   N_SLOTS-1:0]                        cbuf_be_slots,
    input  logic      [   N_SLOTS-1:0][MAX_CHANNELS-1:0][7:0] mit_dma_bursts,
    output logic                                              dma_cbuf_release,
    output logic      [    SLOT_W-1:0]                        dma_cbuf_release_slot,
    // AXI4 write manager
    output logic      [  AXI_ID_W-1:0]                        m_axi_awid,
    output logic      [AXI_ADDR_W-1:0]                        m_axi_awaddr,
    output logic      [           7:0]                        m_axi_awlen,
    output logic      [           2:0]                        m_axi_awsize,
    output logic      [           1:0]                        m_axi_awburst,
    output logic      [           3:0]                        m_axi_awcache,
    output logic      [           2:0]                        m_axi_awprot,
    output logic                                              m_axi_awvalid,
    input  logic                                              m_axi_awready,
    output logic      [AXI_DATA_W-1:0]                        m_axi_wdata,
    output logic      [AXI_STRB_W-1:0]                        m_axi_wstrb,
    output logic                                              m_axi_wlast,
    output logic                                              m_axi_wvalid,
    input  logic                                              m_axi_wready,
    input  logic      [           1:0]                        m_axi_bresp,
    input  logic                                              m_axi_bvalid,
    output logic                                              m_axi_bready,
    // Responses
    input  logic                                              resp_hold,
    output logic                                              resp_valid,
    output logic                                              resp_header,
    output logic                                              resp_error,
    output logic      [   FRAME_W-1:0]                        resp_frame_index,
    output logic      [          11:0]                        resp_chirp,
    output logic      [AXI_ADDR_W-1:0]                        resp_addr
);

  logic unused_almost_full_1;
  logic unused_almost_full_2;
  logic unused_almost_full_3;

  localparam int MAX_OUTSTANDING = 8;
  localparam int HEADER_DEPTH = N_SLOTS;
  localparam int ISSUE_W = 8;
  localparam int LANE_W = N_LANES > 1 ? $clog2(N_LANES) : 1;
  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [3:0]             len;
    logic [FRAME_W-1:0]     frame_index;
    logic [11:0]            chirp;
  } burst_t;

  typedef struct packed {
    logic [AXI_ADDR_W-7:0]           addr;
    logic [SLOT_W-1:0]               slot;
    logic [FRAME_W-1:0]              frame_index;
    logic [11:0]                     chirp;
    logic [N_LANES-1:0][ISSUE_W-1:0] bursts_before;
  } header_t;

  typedef struct packed {
    logic              header;
    logic [LANE_W-1:0] lane;
    logic [3:0]        len;
    logic [SLOT_W-1:0] slot;
  } wjob_t;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic                   header;
    logic [FRAME_W-1:0]     frame_index;
    logic [11:0]            chirp;
  } outstanding_t;

  // ==========================================================================
  // Burst bookkeeping
  // ==========================================================================

  // Every lane counts the bursts it has closed and issued. A header waits
  // until each lane has issued what it had closed with the chirp's last beat,
  // and no later burst passes the header.
  logic [N_LANES-1:0][ISSUE_W-1:0] closed_q;
  logic [N_LANES-1:0][ISSUE_W-1:0] issued_q;
  logic [N_LANES-1:0][ISSUE_W-1:0] closed_now;
  burst_t [N_LANES-1:0] lane_burst;

  for (genvar l = 0; l < N_LANES; l++) begin : g_count
    assign lane_burst[l] = burst_t'(lane_burst_data[l]);
    assign closed_now[l] = closed_q[l] + ISSUE_W'(lane_burst_push[l]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        closed_q[l] <= '0;
      end else if (lane_burst_push[l]) begin
        closed_q[l] <= closed_now[l];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_q[l] <= '0;
      end else if (lane_burst_pop[l]) begin
        issued_q[l] <= issued_q[l] + ISSUE_W'(1);
      end
    end
  end

  // ==========================================================================
  // Header queue
  // ==========================================================================

  header_t header_in;
  header_t header_head;
  logic header_empty;
  logic header_full;
  logic [$clog2(HEADER_DEPTH+1)-1:0] header_count;
  logic header_pop;

  always_comb begin
    header_in.addr          = header_addr[AXI_ADDR_W-1:6];
    header_in.slot          = header_slot;
    header_in.frame_index   = header_frame_index;
    header_in.chirp         = header_chirp;
    header_in.bursts_before = closed_now;
  end

  hrs_fifo #(
      .DEPTH(HEADER_DEPTH),
      .WIDTH($bits(header_t))
  ) headers (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (header_push),
      .fifo_push_data  (header_in),
      .fifo_full       (header_full),
      .fifo_almost_full(unused_almost_full_1),
      .fifo_pop        (header_pop),
      .fifo_pop_data   (header_head),
      .fifo_empty      (header_empty),
      .fifo_count      (header_count)
  );

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic                          issue_ready;
  logic                          header_ready;
  logic         [   N_LANES-1:0] lane_ready;
  logic         [   N_LANES-1:0] lane_grant;
  logic         [    LANE_W-1:0] last_lane_q;
  logic                          job_full;
  logic                          outstanding_full;
  logic                          issue;
  logic         [AXI_ADDR_W-1:0] issue_addr;
  logic         [           3:0] issue_len;
  wjob_t                         issue_job;
  outstanding_t                  issue_outstanding;

  assign issue_ready = (!m_axi_awvalid || m_axi_awready) && !outstanding_full && !job_full;

  always_comb begin
    header_ready = !header_empty;
    for (int l = 0; l < N_LANES; l++) begin
      if (issued_q[l] != header_head.bursts_before[l]) begin
        header_ready = 1'b0;
      end
    end
  end

  for (genvar l = 0; l < N_LANES; l++) begin : g_ready
    assign lane_ready[l] = !lane_burst_empty[l] &&
        (header_empty || issued_q[l] != header_head.bursts_before[l]);
  end

  function automatic int rotate(input logic [LANE_W-1:0] from, input int step);
    int index;
    index = int'(from) + step;
    if (index >= N_LANES) begin
      index = index - N_LANES;
    end
    return index;
  endfunction

  // Header first, then the lanes in turn
  always_comb begin
    lane_grant = '0;
    if (!header_ready) begin
      for (int k = N_LANES; k >= 1; k--) begin
        if (lane_ready[rotate(last_lane_q, k)]) begin
          lane_grant = '0;
          lane_grant[rotate(last_lane_q, k)] = 1'b1;
        end
      end
    end
  end

  assign issue = issue_ready && (header_ready || |lane_grant);
  assign header_pop = issue && header_ready;
  assign lane_burst_pop = issue ? lane_grant : '0;

  always_comb begin
    issue_addr                    = {header_head.addr, 6'b000000};
    issue_len                     = 4'd1;
    issue_job.header              = 1'b1;
    issue_job.lane                = '0;
    issue_job.len                 = 4'd1;
    issue_job.slot                = header_head.slot;
    issue_outstanding.header      = 1'b1;
    issue_outstanding.frame_index = header_head.frame_index;
    issue_outstanding.chirp       = header_head.chirp;
    for (int l = 0; l < N_LANES; l++) begin
      if (lane_grant[l]) begin
        issue_addr                    = {lane_burst[l].addr, 5'b00000};
        issue_len                     = lane_burst[l].len;
        issue_job.header              = 1'b0;
        issue_job.lane                = LANE_W'(l);
        issue_job.len                 = lane_burst[l].len;
        issue_outstanding.header      = 1'b0;
        issue_outstanding.frame_index = lane_burst[l].frame_index;
        issue_outstanding.chirp       = lane_burst[l].chirp;
      end
    end
    issue_outstanding.addr = issue_addr[AXI_ADDR_W-1:5];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_lane_q <= '0;
    end else if (issue && |lane_grant) begin
      for (int l = 0; l < N_LANES; l++) begin
        if (lane_grant[l]) begin
          last_lane_q <= LANE_W'(l);
        end
      end
    end
  end

  // ==========================================================================
  // Address channel
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= '0;
      m_axi_awlen   <= '0;
    end else if (issue) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awaddr  <= issue_addr;
      m_axi_awlen   <= 8'(issue_len);
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;

  // ==========================================================================
  // Write data
  // ==========================================================================

  wjob_t                  job_head;
  logic                   job_empty;
  logic  [           3:0] job_count;
  logic                   job_pop;
  logic  [           3:0] beat_q;
  logic                   w_accept;
  logic  [AXI_DATA_W-1:0] header_beat;

  hrs_fifo #(
      .DEPTH(MAX_OUTSTANDING),
      .WIDTH($bits(wjob_t))
  ) jobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (issue),
      .fifo_push_data  (issue_job),
      .fifo_full       (job_full),
      .fifo_almost_full(unused_almost_full_2),
      .fifo_pop        (job_pop),
      .fifo_pop_data   (job_head),
      .fifo_empty      (job_empty),
      .fifo_count      (job_count)
  );

  hrs_dma_header #(
      .LOG2_NMAX(LOG2_NMAX)
  ) header (
      .header_slot     (cbuf_be_slots[job_head.slot]),
      .header_bursts   (mit_dma_bursts[job_head.slot]),
      .header_peak_bits(header_peak_bits[job_head.slot]),
      .header_beat     (beat_q[0]),
      .header_data     (header_beat)
  );

  assign m_axi_wvalid = !job_empty && (job_head.header || !lane_beat_empty[job_head.lane]);
  assign m_axi_wdata = job_head.header ? header_beat : lane_beat_data[job_head.lane];
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = beat_q == job_head.len;
  assign w_accept = m_axi_wvalid && m_axi_wready;
  assign job_pop = w_accept && m_axi_wlast;

  for (genvar l = 0; l < N_LANES; l++) begin : g_pop
    assign lane_beat_pop[l] = w_accept && !job_head.header && job_head.lane == LANE_W'(l);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (w_accept) begin
      beat_q <= m_axi_wlast ? 4'd0 : beat_q + 4'd1;
    end
  end

  // The slot is free once its header data has left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cbuf_release      <= 1'b0;
      dma_cbuf_release_slot <= '0;
    end else begin
      dma_cbuf_release <= job_pop && job_head.header;
      if (job_pop && job_head.header) begin
        dma_cbuf_release_slot <= job_head.slot;
      end
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  outstanding_t                                 resp_head;
  logic                                         resp_empty;
  logic         [$clog2(MAX_OUTSTANDING+1)-1:0] outstanding_count;

  hrs_fifo #(
      .DEPTH(MAX_OUTSTANDING),
      .WIDTH($bits(outstanding_t))
  ) outstanding (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (issue),
      .fifo_push_data  (issue_outstanding),
      .fifo_full       (outstanding_full),
      .fifo_almost_full(unused_almost_full_3),
      .fifo_pop        (resp_valid),
      .fifo_pop_data   (resp_head),
      .fifo_empty      (resp_empty),
      .fifo_count      (outstanding_count)
  );

  // Responses stall only while the error queue is full
  logic bready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready     = bready_q && !resp_hold;
  assign resp_valid       = m_axi_bvalid && m_axi_bready && !resp_empty;
  assign resp_header      = resp_head.header;
  assign resp_error       = m_axi_bresp != RESP_OKAY;
  assign resp_frame_index = resp_head.frame_index;
  assign resp_chirp       = resp_head.chirp;
  assign resp_addr        = {resp_head.addr, 5'b00000};

  // Flags watched by the checker only
  logic unused_ok;
  assign unused_ok = ^{header_full, header_count, job_count, outstanding_count, header_addr[5:0]};

endmodule
