// ----------------------------------------------------------------------------
// hrs_dma_burst_checker.sv : AW, W and B channel assertions of the output DMA
// ----------------------------------------------------------------------------

module hrs_dma_burst_checker
  import hrs_pkg::*;
#(
    parameter int N_LANES = 2,
    parameter int FRAME_W = 3,
    parameter int BURST_W = 46
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [AXI_ADDR_W-1:0]                 m_axi_awaddr,
    input logic [           3:0]                 m_axi_awlen,
    input logic                                  m_axi_awvalid,
    input logic                                  m_axi_awready,
    input logic                                  m_axi_wlast,
    input logic                                  m_axi_wvalid,
    input logic                                  m_axi_wready,
    input logic                                  m_axi_bvalid,
    input logic                                  m_axi_bready,
    input logic                                  resp_valid,
    input logic [AXI_ADDR_W-1:0]                 resp_addr,
    input logic [           3:0]                 job_count,
    input logic [           3:0]                 outstanding_count,
    input logic [   N_LANES-1:0]                 lane_burst_empty,
    input logic [   N_LANES-1:0][   BURST_W-1:0] lane_burst_data
);

  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [3:0]             len;
    logic [FRAME_W-1:0]     frame_index;
    logic [11:0]            chirp;
  } burst_t;

  // ==========================================================================
  // Bursts as the AXI channels show them
  // ==========================================================================

  // A burst is presented in the first cycle of its AW valid. Its length
  // waits for its W beats and its address for its response, in the order
  // of presentation.
  logic                  aw_hs;
  logic                  w_hs;
  logic                  wlast_hs;
  logic                  b_hs;
  logic                  aw_waiting_q;
  logic                  aw_new;
  int                    aw_open;
  int                    w_open;
  int                    b_open;
  int                    wb_open;
  int                    beat;
  logic [           3:0] length_model [$];
  logic [AXI_ADDR_W-1:0] addr_model   [$];
  logic [           3:0] w_length;
  logic                  w_known;
  logic [AXI_ADDR_W-1:0] addr_head;
  logic                  addr_known;

  assign aw_hs    = m_axi_awvalid && m_axi_awready;
  assign w_hs     = m_axi_wvalid && m_axi_wready;
  assign wlast_hs = w_hs && m_axi_wlast;
  assign b_hs     = m_axi_bvalid && m_axi_bready;
  assign aw_new   = m_axi_awvalid && !aw_waiting_q;

  // Length of the burst whose W beats are on the channel
  always_comb begin
    w_known  = length_model.size() != 0 || aw_new;
    w_length = length_model.size() != 0 ? length_model[0] : m_axi_awlen;
  end

  // Address of the oldest burst waiting for its response
  always_comb begin
    addr_known = addr_model.size() != 0;
    addr_head  = addr_known ? addr_model[0] : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting_q <= 1'b0;
      aw_open      <= 0;
      w_open       <= 0;
      b_open       <= 0;
      wb_open      <= 0;
      beat         <= 0;
      length_model.delete();
      addr_model.delete();
    end else begin
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
      aw_open      <= aw_open + int'(aw_hs) - int'(b_hs);
      w_open       <= w_open + int'(aw_new) - int'(wlast_hs);
      b_open       <= b_open + int'(aw_new) - int'(b_hs);
      wb_open      <= wb_open + int'(wlast_hs) - int'(b_hs);
      if (w_hs) begin
        beat <= m_axi_wlast ? 0 : beat + 1;
      end
      if (aw_new) begin
        length_model.push_back(m_axi_awlen);
        addr_model.push_back(m_axi_awaddr);
      end
      if (wlast_hs && length_model.size() != 0) begin
        void'(length_model.pop_front());
      end
      if (b_hs && addr_model.size() != 0) begin
        void'(addr_model.pop_front());
      end
    end
  end

  // ==========================================================================
  // Write data
  // ==========================================================================

  w_jobs_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(job_count) == w_open + int'(aw_new))
  else $error("%m: %0d W jobs queued for %0d bursts without their data", job_count,
              w_open + int'(aw_new));

  wlast_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_hs |-> w_known && m_axi_wlast == (beat == int'(w_length)))
  else $error("%m: wlast %0d on beat %0d of a burst of %0d beats", m_axi_wlast, beat + 1,
              int'(w_length) + 1);

  w_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> beat <= int'(w_length))
  else $error("%m: beat %0d of a burst of %0d beats", beat + 1, int'(w_length) + 1);

  // ==========================================================================
  // Responses
  // ==========================================================================

  resp_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) b_hs |-> resp_valid)
  else $error("%m: write response taken without a burst waiting for it");

  resp_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(outstanding_count) == b_open + int'(aw_new))
  else $error("%m: %0d response entries for %0d bursts without their response",
              outstanding_count, b_open + int'(aw_new));

  resp_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_hs |-> addr_known && resp_addr[AXI_ADDR_W-1:5] == addr_head[AXI_ADDR_W-1:5])
  else $error("%m: response taken for %h, oldest burst waiting is at %h", resp_addr, addr_head);

  // ==========================================================================
  // What the proofs assume of their neighbours
  // ==========================================================================

  // The subordinate answers only bursts whose address and last beat it took
  // in an earlier cycle
  b_after_aw_w_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> aw_open > 0 && wb_open > 0)
  else $error("%m: write response before the address or the last beat of its burst");

  // The head of every lane's burst queue lies inside one 4 KB page
  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    burst_t head;

    assign head = burst_t'(lane_burst_data[l]);

    // Only the address and length of a queued burst are checked here
    logic unused_ok;
    assign unused_ok = ^{head.addr[BEAT_ADDR_W-1:7], head.frame_index, head.chirp};

    lane_head_page_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !lane_burst_empty[l] |-> 8'(head.addr[6:0]) + 8'(head.len) <= 8'd127)
    else $error("%m: queued burst at beat %h of %0d beats crosses 4 KB", head.addr,
                int'(head.len) + 1);
  end

endmodule

bind hrs_dma_burst hrs_dma_burst_checker #(
    .N_LANES(N_LANES),
    .FRAME_W(FRAME_W),
    .BURST_W(BURST_W)
) burst_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen[3:0]),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .resp_valid       (resp_valid),
    .resp_addr        (resp_addr),
    .job_count        (job_count),
    .outstanding_count(outstanding_count),
    .lane_burst_empty (lane_burst_empty),
    .lane_burst_data  (lane_burst_data)
);

