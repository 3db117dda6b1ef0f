// ----------------------------------------------------------------------------
// hrs_dma_burst_formal.sv : AW, W and B channel proofs of the output DMA
// ----------------------------------------------------------------------------

module hrs_dma_burst_formal
  import hrs_pkg::*;
#(
    parameter int N_LANES = 2,
    parameter int LOG2_NMAX = 11,
    parameter int FRAME_W = 3,
    parameter int BURST_W = (AXI_ADDR_W - 5) + 4 + FRAME_W + 12
) (
    input logic                                          clk,
    // Lanes, free under the queue rules below
    input logic            [N_LANES-1:0]                 lane_burst_push,
    input logic            [N_LANES-1:0][   BURST_W-1:0] lane_burst_data,
    input logic            [N_LANES-1:0]                 lane_burst_empty,
    input logic            [N_LANES-1:0][AXI_DATA_W-1:0] lane_beat_data,
    input logic            [N_LANES-1:0]                 lane_beat_empty,
    // Headers, free
    input logic                                          header_push,
    input logic            [AXI_ADDR_W-1:0]              header_addr,
    input logic            [    SLOT_W-1:0]              header_slot,
    input logic            [   FRAME_W-1:0]              header_frame_index,
    input logic            [          11:0]              header_chirp,
    input hrs_slot_t       [   N_SLOTS-1:0]              cbuf_be_slots,
    input logic            [   N_SLOTS-1:0][ W_PEAK-1:0] header_peak_bits,
    // Error queue of hrs_dma, free
    input logic                                          resp_hold,
    // AXI4 subordinate, free under the rules below
    input logic                                          m_axi_awready,
    input logic                                          m_axi_wready,
    input logic            [           1:0]              m_axi_bresp,
    input logic                                          m_axi_bvalid,
    // Picks the followed burst
    input logic                                          track
);

  localparam int CNT_W = 5;
  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [3:0]             len;
    logic [FRAME_W-1:0]     frame_index;
    logic [11:0]            chirp;
  } burst_t;

  logic                                  rst_n;
  logic            [     N_LANES-1:0]    lane_burst_pop;
  logic            [     N_LANES-1:0]    lane_beat_pop;
  logic                                  dma_cbuf_release;
  logic            [      SLOT_W-1:0]    dma_cbuf_release_slot;
  logic            [    AXI_ID_W-1:0]    m_axi_awid;
  logic            [  AXI_ADDR_W-1:0]    m_axi_awaddr;
  logic            [             7:0]    m_axi_awlen;
  logic            [             2:0]    m_axi_awsize;
  logic            [             1:0]    m_axi_awburst;
  logic            [             3:0]    m_axi_awcache;
  logic            [             2:0]    m_axi_awprot;
  logic                                  m_axi_awvalid;
  logic            [  AXI_DATA_W-1:0]    m_axi_wdata;
  logic            [  AXI_STRB_W-1:0]    m_axi_wstrb;
  logic                                  m_axi_wlast;
  logic                                  m_axi_wvalid;
  logic                                  m_axi_bready;
  logic                                  resp_valid;
  logic                                  resp_header;
  logic                                  resp_error;
  logic            [     FRAME_W-1:0]    resp_frame_index;
  logic            [            11:0]    resp_chirp;
  logic            [  AXI_ADDR_W-1:0]    resp_addr;

  hrs_dma_burst #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX),
      .FRAME_W  (FRAME_W),
      .BURST_W  (BURST_W)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lane_burst_push      (lane_burst_push),
      .lane_burst_data      (lane_burst_data),
      .lane_burst_empty     (lane_burst_empty),
      .lane_burst_pop       (lane_burst_pop),
      .lane_beat_data       (lane_beat_data),
      .lane_beat_empty      (lane_beat_empty),
      .lane_beat_pop        (lane_beat_pop),
      .header_push          (header_push),
      .header_addr          (header_addr),
      .header_slot          (header_slot),
      .header_frame_index   (header_frame_index),
      .header_chirp         (header_chirp),
      .header_peak_bits     (header_peak_bits),
      .cbuf_be_slots        (cbuf_be_slots),
      .dma_cbuf_release     (dma_cbuf_release),
      .dma_cbuf_release_slot(dma_cbuf_release_slot),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .resp_hold            (resp_hold),
      .resp_valid           (resp_valid),
      .resp_header          (resp_header),
      .resp_error           (resp_error),
      .resp_frame_index     (resp_frame_index),
      .resp_chirp           (resp_chirp),
      .resp_addr            (resp_addr)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ==========================================================================
  // Lanes
  // ==========================================================================

  // What task dma_lane proves of every lane: the head of its burst queue is
  // a burst inside one 4 KB page (lane_head_page_a), and a staged beat stays
  // shown until it is popped (lane_beat_held_a). Pushes, queue contents and
  // the timing of both queues are otherwise free.
  logic [N_LANES-1:0] beat_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_held_q <= '0;
    end else begin
      beat_held_q <= ~lane_beat_empty & ~lane_beat_pop;
    end
  end

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    burst_t head;

    assign head = burst_t'(lane_burst_data[l]);

    dma_lane_head_page_m :
    assume property (@(posedge clk) lane_burst_empty[l]
                     || {1'b0, head.addr[6:0]} + 8'(head.len) <= 8'd127);

    dma_lane_beat_held_m :
    assume property (@(posedge clk) !beat_held_q[l] || !lane_beat_empty[l]);
  end

  // ==========================================================================
  // Handshakes and counts
  // ==========================================================================

  logic             aw_hs;
  logic             w_hs;
  logic             wlast_hs;
  logic             b_hs;
  logic             aw_waiting_q;
  logic             aw_new;
  logic [CNT_W-1:0] aw_open_q;
  logic [CNT_W-1:0] w_open_q;
  logic [CNT_W-1:0] b_open_q;
  logic [CNT_W-1:0] wb_open_q;

  assign aw_hs    = m_axi_awvalid && m_axi_awready;
  assign w_hs     = m_axi_wvalid && m_axi_wready;
  assign wlast_hs = w_hs && m_axi_wlast;
  assign b_hs     = m_axi_bvalid && m_axi_bready;

  // A burst is presented in the first cycle of its AW valid
  assign aw_new   = m_axi_awvalid && !aw_waiting_q;

  // Bursts accepted on AW and not answered (aw_open_q), presented and not
  // fully written (w_open_q), presented and not answered (b_open_q), and
  // fully written and not answered (wb_open_q)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting_q <= 1'b0;
      aw_open_q    <= '0;
      w_open_q     <= '0;
      b_open_q     <= '0;
      wb_open_q    <= '0;
    end else begin
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
      aw_open_q    <= aw_open_q + CNT_W'(aw_hs) - CNT_W'(b_hs);
      w_open_q     <= w_open_q + CNT_W'(aw_new) - CNT_W'(wlast_hs);
      b_open_q     <= b_open_q + CNT_W'(aw_new) - CNT_W'(b_hs);
      wb_open_q    <= wb_open_q + CNT_W'(wlast_hs) - CNT_W'(b_hs);
    end
  end

  // ==========================================================================
  // AXI subordinate
  // ==========================================================================

  // Any awready and wready. A response comes only for a burst whose address
  // and last data beat were both accepted in an earlier cycle, responses
  // keep the order of the bursts (one ID), and bvalid stays up until taken.
  // bresp is free in every cycle.
  logic b_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_waiting_q <= 1'b0;
    end else begin
      b_waiting_q <= m_axi_bvalid && !m_axi_bready;
    end
  end

  dma_b_after_aw_w_m :
  assume property (@(posedge clk) !m_axi_bvalid || (rst_n && aw_open_q != '0 && wb_open_q != '0));

  dma_b_held_m :
  assume property (@(posedge clk) !b_waiting_q || m_axi_bvalid);

  // ==========================================================================
  // Followed burst
  // ==========================================================================

  // A free input picks one burst as it is presented. Its W job and its
  // response entry are then the newest in their queues, so the bursts ahead
  // of it are the queue counts less one; dma_w_jobs_a and dma_resp_queue_a
  // tie both counts to the channel counts above. The wrapper keeps its
  // length and address, counts down the bursts ahead of it on the W and B
  // channels, and counts its own W beats.
  logic                   armed_q;
  logic                   arm;
  logic                   tracked;
  logic [            3:0] len_q;
  logic [BEAT_ADDR_W-1:0] addr_q;
  logic [            3:0] w_ahead_q;
  logic [            3:0] b_ahead_q;
  logic                   w_finished_q;
  logic                   b_finished_q;
  logic [            4:0] beats_q;
  logic [            3:0] t_len;
  logic [BEAT_ADDR_W-1:0] t_addr;
  logic [            3:0] t_w_ahead;
  logic [            3:0] t_b_ahead;
  logic                   t_beat;
  logic                   t_resp;

  assign arm       = !armed_q && aw_new && track;
  assign tracked   = armed_q || arm;
  assign t_len     = armed_q ? len_q : m_axi_awlen[3:0];
  assign t_addr    = armed_q ? addr_q : m_axi_awaddr[AXI_ADDR_W-1:5];
  assign t_w_ahead = armed_q ? w_ahead_q : dut.job_count - 4'd1;
  assign t_b_ahead = armed_q ? b_ahead_q : 4'(dut.outstanding_count) - 4'd1;
  assign t_beat    = tracked && !w_finished_q && t_w_ahead == '0 && w_hs;
  assign t_resp    = tracked && !b_finished_q && t_b_ahead == '0 && b_hs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q      <= 1'b0;
      len_q        <= '0;
      addr_q       <= '0;
      w_ahead_q    <= '0;
      b_ahead_q    <= '0;
      w_finished_q <= 1'b0;
      b_finished_q <= 1'b0;
      beats_q      <= '0;
    end else if (tracked) begin
      armed_q   <= 1'b1;
      len_q     <= t_len;
      addr_q    <= t_addr;
      w_ahead_q <= t_w_ahead - 4'(wlast_hs && t_w_ahead != '0);
      b_ahead_q <= t_b_ahead - 4'(b_hs && t_b_ahead != '0);
      if (t_beat) begin
        beats_q <= beats_q + 5'd1;
        if (m_axi_wlast) begin
          w_finished_q <= 1'b1;
        end
      end
      if (t_resp) begin
        b_finished_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // History
  // ==========================================================================

  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [           7:0] awlen_q;
  logic                  w_waiting_q;
  logic                  wlast_q;

  always_ff @(posedge clk) begin
    awaddr_q <= m_axi_awaddr;
    awlen_q  <= m_axi_awlen;
    wlast_q  <= m_axi_wlast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_waiting_q <= 1'b0;
    end else begin
      w_waiting_q <= m_axi_wvalid && !m_axi_wready;
    end
  end

  // ==========================================================================
  // Queue positions of the followed burst
  // ==========================================================================

  // The W job and response entry of a burst are the newest in their queues
  // while its AW is shown, and the followed burst's entries sit the bursts
  // ahead of it past the queue heads. These white-box lemmas name the queue
  // storage of hrs_fifo; they are proved like every other property and
  // carry the order proofs below.
  localparam int Q_PTR_W = 3;

  typedef struct packed {
    logic              header;
    logic [(N_LANES > 1 ? $clog2(N_LANES) : 1)-1:0] lane;
    logic [3:0]        len;
    logic [SLOT_W-1:0] slot;
  } wjob_t;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic                   header;
    logic [FRAME_W-1:0]     frame_index;
    logic [11:0]            chirp;
  } outstanding_t;

  logic   [Q_PTR_W-1:0] job_rd;
  logic   [Q_PTR_W-1:0] job_wr;
  logic   [Q_PTR_W-1:0] out_rd;
  logic   [Q_PTR_W-1:0] out_wr;
  wjob_t                job_newest;
  wjob_t                job_followed;
  wjob_t                job_head;
  outstanding_t         out_newest;
  outstanding_t         out_followed;

  assign job_rd       = dut.jobs.g_flops.rd_ptr_q;
  assign job_wr       = dut.jobs.wr_ptr_q;
  assign out_rd       = dut.outstanding.g_flops.rd_ptr_q;
  assign out_wr       = dut.outstanding.wr_ptr_q;
  assign job_newest   = wjob_t'(dut.jobs.g_flops.mem[job_wr-Q_PTR_W'(1)]);
  assign job_followed = wjob_t'(dut.jobs.g_flops.mem[job_rd+Q_PTR_W'(w_ahead_q)]);
  assign job_head     = wjob_t'(dut.jobs.g_flops.mem[job_rd]);
  assign out_newest   = outstanding_t'(dut.outstanding.g_flops.mem[out_wr-Q_PTR_W'(1)]);
  assign out_followed = outstanding_t'(dut.outstanding.g_flops.mem[out_rd+Q_PTR_W'(b_ahead_q)]);

  // The channel counts agree with one another
  dma_lemma_counts_a :
  assert property (@(posedge clk) !rst_n
                   || (b_open_q == aw_open_q + CNT_W'(aw_waiting_q)
                       && b_open_q == w_open_q + wb_open_q
                       && b_open_q <= CNT_W'(8)
                       && w_open_q <= CNT_W'(8)
                       && wb_open_q <= CNT_W'(8)
                       && (!aw_waiting_q || m_axi_awvalid)
                       && (!b_waiting_q || (aw_open_q != '0 && wb_open_q != '0))));

  // Every job held names a lane that exists
  logic [7:0] job_lane_ok;

  for (genvar i = 0; i < 8; i++) begin : g_job
    wjob_t job;

    assign job = wjob_t'(dut.jobs.g_flops.mem[i]);
    assign job_lane_ok[i] = Q_PTR_W'(i) - job_rd >= Q_PTR_W'(dut.job_count)
                            && dut.job_count != 4'd8
                            || int'(job.lane) < N_LANES;
  end

  dma_lemma_w_queue_a :
  assert property (@(posedge clk) !rst_n
                   || (dut.job_count <= 4'd8
                       && job_wr == job_rd + Q_PTR_W'(dut.job_count)
                       && dut.job_empty == (dut.job_count == '0)
                       && dut.job_full == (dut.job_count == 4'd8)
                       && (!m_axi_awvalid || job_newest.len == m_axi_awlen[3:0])
                       && job_lane_ok == '1
                       && (dut.job_count != '0 || dut.beat_q == '0)
                       && (dut.job_count == '0 || dut.beat_q <= job_head.len)));

  dma_lemma_w_followed_a :
  assert property (@(posedge clk) !rst_n
                   || ((armed_q || (beats_q == '0 && !w_finished_q))
                       && (!b_finished_q || w_finished_q)
                       && (!w_finished_q || beats_q == {1'b0, len_q} + 5'd1)
                       && (!(armed_q && !w_finished_q)
                           || ({1'b0, w_ahead_q} < {1'b0, dut.job_count}
                               && job_followed.len == len_q
                               && (w_ahead_q != '0 || dut.beat_q == beats_q[3:0])
                               && (w_ahead_q == '0 || beats_q == '0)
                               && beats_q <= {1'b0, len_q}))));

  dma_lemma_b_queue_a :
  assert property (@(posedge clk) !rst_n
                   || (dut.outstanding_count <= 4'd8
                       && out_wr == out_rd + Q_PTR_W'(dut.outstanding_count)
                       && dut.resp_empty == (dut.outstanding_count == '0)
                       && dut.outstanding_full == (dut.outstanding_count == 4'd8)
                       && (!m_axi_awvalid || out_newest.addr == m_axi_awaddr[AXI_ADDR_W-1:5])));

  dma_lemma_b_followed_a :
  assert property (@(posedge clk) !(rst_n && armed_q && !b_finished_q)
                   || ({1'b0, b_ahead_q} < {1'b0, dut.outstanding_count}
                       && out_followed.addr == addr_q
                       && 5'(b_ahead_q) < b_open_q
                       && (w_finished_q
                           || (5'(w_ahead_q) < w_open_q
                               && wb_open_q == 5'(b_ahead_q) - 5'(w_ahead_q)))));

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Burst shape
  dma_aw_len_a :
  assert property (@(posedge clk) !(rst_n && m_axi_awvalid) || m_axi_awlen <= 8'd15);

  dma_aw_page_a :
  assert property (@(posedge clk) !(rst_n && m_axi_awvalid)
                   || 13'(m_axi_awaddr[11:0]) + 13'({m_axi_awlen[3:0], 5'd0}) + 13'd32
                      <= 13'd4096);

  dma_aw_fixed_a :
  assert property (@(posedge clk) !(rst_n && m_axi_awvalid)
                   || (m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01
                       && m_axi_awaddr[4:0] == '0 && m_axi_awlen[7:4] == '0));

  dma_aw_held_a :
  assert property (@(posedge clk) !(rst_n && aw_waiting_q)
                   || (m_axi_awvalid && m_axi_awaddr == awaddr_q && m_axi_awlen == awlen_q));

  // Outstanding bursts and responses
  dma_outstanding_a :
  assert property (@(posedge clk) !rst_n || aw_open_q <= CNT_W'(8));

  dma_resp_counted_a :
  assert property (@(posedge clk) !(rst_n && b_hs) || resp_valid);

  dma_resp_queue_a :
  assert property (@(posedge clk) !rst_n
                   || {1'b0, dut.outstanding_count} == b_open_q + CNT_W'(aw_new));

  dma_resp_order_a :
  assert property (@(posedge clk) !(rst_n && t_resp)
                   || (resp_valid && resp_addr[AXI_ADDR_W-1:5] == t_addr));

  // Write data
  dma_w_jobs_a :
  assert property (@(posedge clk) !rst_n || {1'b0, dut.job_count} == w_open_q + CNT_W'(aw_new));

  dma_w_after_aw_a :
  assert property (@(posedge clk) !(rst_n && m_axi_wvalid) || w_open_q != '0 || aw_new);

  dma_w_held_a :
  assert property (@(posedge clk) !(rst_n && w_waiting_q)
                   || (m_axi_wvalid && m_axi_wlast == wlast_q));

  dma_wlast_a :
  assert property (@(posedge clk) !(rst_n && t_beat) || m_axi_wlast == (beats_q == {1'b0, t_len}));

  dma_w_beats_a :
  assert property (@(posedge clk) !(rst_n && t_beat) || beats_q <= {1'b0, t_len});

  // ==========================================================================
  // Reachability of the environment
  // ==========================================================================

  // Run by the cover task, so that an environment rule that rules out the
  // cases proved above would show as a cover not reached
  dma_outstanding_full_c :
  cover property (@(posedge clk) rst_n && aw_open_q == CNT_W'(8));

  dma_long_burst_c :
  cover property (@(posedge clk) rst_n && t_beat && m_axi_wlast && t_len == 4'd15);

  // The followed burst's data all written before its AW is accepted
  logic aw_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken_q <= 1'b0;
    end else if (tracked && aw_hs) begin
      aw_taken_q <= 1'b1;
    end
  end

  dma_w_before_aw_c :
  cover property (@(posedge clk) rst_n && t_beat && m_axi_wlast && !aw_taken_q && !aw_hs);

  dma_resp_followed_c :
  cover property (@(posedge clk) rst_n && t_resp && b_open_q >= CNT_W'(3));

  dma_resp_held_c :
  cover property (@(posedge clk) rst_n && b_waiting_q && resp_hold);

endmodule
