// ----------------------------------------------------------------------------
// hrs_cube_write_checker.sv : AW, W and B channel assertions of the writer
// ----------------------------------------------------------------------------

module hrs_cube_write_checker
  import hrs_frame_pkg::*;
#(
    parameter int LEN_W = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic           [FP_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic           [              7:0] m_axi_awlen,
    input logic                               m_axi_awvalid,
    input logic                               m_axi_awready,
    input logic                               m_axi_wlast,
    input logic                               m_axi_wvalid,
    input logic                               m_axi_wready,
    input logic                               m_axi_bvalid,
    input logic                               m_axi_bready,
    input logic                               burst_pop,
    input logic           [        LEN_W-1:0] burst_len,
    input logic                               in_take,
    input hrs_write_tag_t                     cell_write_tag,
    input logic                               region_open_q
);

  // ==========================================================================
  // Bursts as the channels show them
  // ==========================================================================

  // A burst's length is known from the cycle it leaves the burst queue. Its
  // W beats and its address follow in that order on their own channels.
  logic             aw_hs;
  logic             w_hs;
  logic             b_hs;
  logic             aw_waiting_q;
  logic             aw_new;
  logic             after_reset_q;
  int               aw_offered;
  int               aw_taken;
  int               w_done;
  int               b_done;
  int               beat;
  logic             w_busy_q;
  logic [LEN_W-1:0] w_lengths     [$];
  logic [LEN_W-1:0] aw_lengths    [$];
  logic [LEN_W-1:0] w_length;
  logic             w_known;
  logic [LEN_W-1:0] aw_length;
  logic             aw_known;

  assign aw_hs  = m_axi_awvalid && m_axi_awready;
  assign w_hs   = m_axi_wvalid && m_axi_wready;
  assign b_hs   = m_axi_bvalid && m_axi_bready;
  assign aw_new = m_axi_awvalid && !aw_waiting_q;

  always_comb begin
    w_known   = w_lengths.size() != 0;
    w_length  = w_known ? w_lengths[0] : '0;
    aw_known  = aw_lengths.size() != 0;
    aw_length = aw_known ? aw_lengths[0] : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting_q  <= 1'b0;
      after_reset_q <= 1'b0;
      aw_offered    <= 0;
      aw_taken      <= 0;
      w_done        <= 0;
      b_done        <= 0;
      beat          <= 0;
      w_busy_q      <= 1'b0;
      w_lengths.delete();
      aw_lengths.delete();
    end else begin
      aw_waiting_q  <= m_axi_awvalid && !m_axi_awready;
      after_reset_q <= 1'b1;
      aw_offered    <= aw_offered + int'(aw_new);
      aw_taken      <= aw_taken + int'(aw_hs);
      w_done        <= w_done + int'(w_hs && m_axi_wlast);
      b_done        <= b_done + int'(b_hs);
      if (w_hs) begin
        beat     <= m_axi_wlast ? 0 : beat + 1;
        w_busy_q <= !m_axi_wlast;
      end
      if (burst_pop) begin
        w_lengths.push_back(burst_len);
        aw_lengths.push_back(burst_len);
      end
      if (w_hs && m_axi_wlast && w_known) begin
        void'(w_lengths.pop_front());
      end
      if (aw_new && aw_known) begin
        void'(aw_lengths.pop_front());
      end
    end
  end

  // ==========================================================================
  // Address channel
  // ==========================================================================

  awlen_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen <= 8'd15)
  else $error("%m: AWLEN %0d", m_axi_awlen);

  aw_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 8'(m_axi_awaddr[11:5]) + m_axi_awlen <= 8'd127)
  else $error("%m: burst at %h of %0d beats crosses 4 KB", m_axi_awaddr, int'(m_axi_awlen) + 1);

  aw_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("%m: AW burst changed or withdrawn before AWREADY");

  aw_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_new |-> aw_known && int'(m_axi_awlen) == int'(aw_length))
  else $error("%m: AWLEN %0d, the burst queue gave %0d", m_axi_awlen, aw_length);

  // ==========================================================================
  // Write data
  // ==========================================================================

  wlast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_hs |-> w_known && m_axi_wlast == (beat == int'(w_length)))
  else
    $error(
        "%m: WLAST %0d on beat %0d of a burst of %0d beats",
        m_axi_wlast,
        beat + 1,
        int'(w_length) + 1
    );

  // W never waits for AWREADY: while an address is offered whose data has
  // not all been written, W is offered too, and a burst's beats follow
  // each other without a gap
  w_with_aw_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && w_done < aw_offered + int'(aw_new) |-> m_axi_wvalid)
  else $error("%m: address offered without its write data");

  w_no_gap_a :
  assert property (@(posedge clk) disable iff (!rst_n) w_busy_q |-> m_axi_wvalid)
  else $error("%m: gap in the write data of a burst");

  w_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wlast
  ))
  else $error("%m: W beat withdrawn before WREADY");

  // ==========================================================================
  // Responses
  // ==========================================================================

  bready_a :
  assert property (@(posedge clk) disable iff (!rst_n) after_reset_q |-> m_axi_bready)
  else $error("%m: BREADY low outside reset");

  outstanding_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_offered + int'(aw_new) - b_done <= FP_MAX_OUTSTANDING_WRITES)
  else $error("%m: %0d write bursts outstanding", aw_offered + int'(aw_new) - b_done);

  b_after_aw_a :
  assert property (@(posedge clk) disable iff (!rst_n) b_hs |-> b_done < aw_taken && b_done < w_done)
  else $error("%m: write response before the address or the last beat of its burst");

  // ==========================================================================
  // Input stream
  // ==========================================================================

  // Rows of a copy arrive as 0, 1, 2 and so on, each as a row region then
  // a power region
  int   next_row  [JOB_COPIES];
  logic want_power[JOB_COPIES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < JOB_COPIES; c++) begin
        next_row[c]   <= 0;
        want_power[c] <= 1'b0;
      end
    end else if (in_take && !region_open_q) begin
      if (cell_write_tag.kind == WRITE_POWER) begin
        want_power[cell_write_tag.copy] <= 1'b0;
        next_row[cell_write_tag.copy] <= cell_write_tag.job_last ? 0 : int'(cell_write_tag.row) + 1;
      end else begin
        want_power[cell_write_tag.copy] <= 1'b1;
      end
    end
  end

  region_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take && !region_open_q |->
      cell_write_tag.kind == (want_power[cell_write_tag.copy] ? WRITE_POWER : WRITE_HEADER))
  else $error("%m: region starts with kind %0d", cell_write_tag.kind);

  row_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take && !region_open_q && cell_write_tag.kind == WRITE_HEADER |->
      int'(cell_write_tag.row) == next_row[cell_write_tag.copy] || cell_write_tag.row == '0)
  else
    $error(
        "%m: row %0d of copy %0d, expected %0d",
        cell_write_tag.row,
        cell_write_tag.copy,
        next_row[cell_write_tag.copy]
    );

  job_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take && cell_write_tag.job_last |->
      cell_write_tag.region_last && cell_write_tag.kind == WRITE_POWER)
  else $error("%m: job's last beat is not the last beat of a power row");

endmodule

bind hrs_cube_write hrs_cube_write_checker #(
    .LEN_W(LEN_W)
) write_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .burst_pop     (burst_pop),
    .burst_len     (burst_head.len),
    .in_take       (tag_valid_q),
    .cell_write_tag(tag_q),
    .region_open_q (region_open_q)
);
