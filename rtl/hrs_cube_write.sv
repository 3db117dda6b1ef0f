// ----------------------------------------------------------------------------
// hrs_cube_write.sv : AXI4 write manager for rows and power rows
// ----------------------------------------------------------------------------

module hrs_cube_write
  import hrs_frame_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  hrs_job_run_t       [     JOB_COPIES-1:0] job_run,
    // Cell buffer
    input  logic                                     cell_write_valid,
    input  logic               [  FP_AXI_DATA_W-1:0] cell_write_data,
    input  hrs_write_tag_t                           cell_write_tag,
    output logic                                     write_cell_ready,
    // Job sequencer
    output logic                                     write_job_done,
    output logic                                     write_job_done_copy,
    output logic                                     write_job_error,
    output logic                                     write_job_error_copy,
    // Registers
    output logic                                     write_regs_err_valid,
    output hrs_frame_err_rec_t                       write_regs_err,
    output logic                                     write_regs_bresp,
    // AXI4 write manager
    output logic               [    FP_AXI_ID_W-1:0] m_axi_awid,
    output logic               [  FP_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic               [                7:0] m_axi_awlen,
    output logic               [                2:0] m_axi_awsize,
    output logic               [                1:0] m_axi_awburst,
    output logic               [                3:0] m_axi_awcache,
    output logic               [                2:0] m_axi_awprot,
    output logic                                     m_axi_awvalid,
    input  logic                                     m_axi_awready,
    output logic               [  FP_AXI_DATA_W-1:0] m_axi_wdata,
    output logic               [FP_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                                     m_axi_wlast,
    output logic                                     m_axi_wvalid,
    input  logic                                     m_axi_wready,
    input  logic               [    FP_AXI_ID_W-1:0] m_axi_bid,
    input  logic               [                1:0] m_axi_bresp,
    input  logic                                     m_axi_bvalid,
    output logic                                     m_axi_bready
);

  localparam int BEAT_ADDR_W = FP_AXI_ADDR_W - 5;
  localparam int PAGE_W = 7;  // beats of a 4 KB page
  localparam int LEN_W = 4;  // beats - 1
  localparam int BEAT_DEPTH = 64;
  localparam int BURST_DEPTH = 16;
  // The beat queue's RAM shows a pushed beat at its output three cycles
  // later, so a closed burst waits as long before it can be offered: one
  // cycle in the tag register and two in the delay line
  localparam int CLOSE_DELAY = 2;
  localparam int BURST_ROOM = BURST_DEPTH - CLOSE_DELAY - 2;
  localparam int OUTSTANDING = FP_MAX_OUTSTANDING_WRITES;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef logic [BEAT_ADDR_W-1:0] beat_addr_t;

  typedef struct packed {
    beat_addr_t        addr;
    logic [LEN_W-1:0]  len;
    logic [COPY_W-1:0] copy;
    logic              job_last;
  } burst_t;

  logic                            unused_beat_almost_full;
  logic                            unused_wjob_almost_full;
  logic                            unused_resp_almost_full;

  // ==========================================================================
  // Burst former
  // ==========================================================================

  logic                            in_take;
  logic                            tag_valid_q;
  hrs_write_tag_t                  tag_q;
  logic                            beat_full;
  logic                            burst_almost_full;
  logic                            region_open_q;
  beat_addr_t                      region_next_q;
  beat_addr_t     [JOB_COPIES-1:0] row_next_q;
  beat_addr_t     [JOB_COPIES-1:0] power_next_q;
  beat_addr_t                      region_base;
  beat_addr_t                      region_stride;
  beat_addr_t                      region_start;
  beat_addr_t                      beat_addr;
  logic                            burst_open_q;
  beat_addr_t                      burst_addr_q;
  logic           [     LEN_W-1:0] burst_len_q;
  logic                            burst_first;
  burst_t                          closed;
  logic                            close;
  logic                            power_kind;
  logic                            first_row;

  assign write_cell_ready = !beat_full && !burst_almost_full;
  assign in_take = cell_write_valid && write_cell_ready;

  // The beat enters the beat queue as it is taken, and its tag is worked on
  // one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= in_take;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      tag_q <= cell_write_tag;
    end
  end

  assign power_kind = tag_q.kind == WRITE_POWER;
  assign first_row  = tag_q.row == '0;

  // Bases and strides are taken with bits 4 to 0 cleared
  always_comb begin
    if (power_kind) begin
      region_base   = job_run[tag_q.copy].power_base[31:5];
      region_stride = job_run[tag_q.copy].power_stride[31:5];
      region_start  = first_row ? region_base : power_next_q[tag_q.copy];
    end else begin
      region_base   = job_run[tag_q.copy].row_base[31:5];
      region_stride = job_run[tag_q.copy].row_stride[31:5];
      region_start  = first_row ? region_base : row_next_q[tag_q.copy];
    end
  end

  assign beat_addr   = region_open_q ? region_next_q : region_start;
  assign burst_first = !burst_open_q;

  // A burst closes on its sixteenth beat, its region's last and a page's last
  always_comb begin
    closed.addr     = burst_first ? beat_addr : burst_addr_q;
    closed.len      = burst_first ? '0 : burst_len_q + LEN_W'(1);
    closed.copy     = tag_q.copy;
    closed.job_last = tag_q.job_last;
    close           = tag_q.region_last || closed.len == '1 || beat_addr[PAGE_W-1:0] == '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_open_q <= 1'b0;
      region_next_q <= '0;
      burst_open_q  <= 1'b0;
      burst_addr_q  <= '0;
      burst_len_q   <= '0;
    end else if (tag_valid_q) begin
      region_open_q <= !tag_q.region_last;
      region_next_q <= beat_addr + BEAT_ADDR_W'(1);
      burst_open_q  <= !close;
      burst_addr_q  <= closed.addr;
      burst_len_q   <= closed.len;
    end
  end

  // Start of each copy's next row and power row
  for (genvar c = 0; c < JOB_COPIES; c++) begin : g_copy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_next_q[c]   <= '0;
        power_next_q[c] <= '0;
      end else if (tag_valid_q && !region_open_q && tag_q.copy == COPY_W'(c)) begin
        if (power_kind) begin
          power_next_q[c] <= region_start + region_stride;
        end else begin
          row_next_q[c] <= region_start + region_stride;
        end
      end
    end
  end

  // ==========================================================================
  // Beat and burst queues
  // ==========================================================================

  logic   [          CLOSE_DELAY-1:0] delay_valid_q;
  burst_t [          CLOSE_DELAY-1:0] delay_burst_q;
  logic                               burst_empty;
  logic                               burst_full;
  logic                               burst_pop;
  burst_t                             burst_head;
  logic   [$clog2(BURST_DEPTH+1)-1:0] burst_count;
  logic                               beat_empty;
  logic                               beat_pop;
  logic   [        FP_AXI_DATA_W-1:0] beat_head;
  logic   [ $clog2(BEAT_DEPTH+1)-1:0] beat_count;

  hrs_fifo #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH(FP_AXI_DATA_W)
  ) beats (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (in_take),
      .fifo_push_data  (cell_write_data),
      .fifo_full       (beat_full),
      .fifo_almost_full(unused_beat_almost_full),
      .fifo_pop        (beat_pop),
      .fifo_pop_data   (beat_head),
      .fifo_empty      (beat_empty),
      .fifo_count      (beat_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[CLOSE_DELAY-2:0], tag_valid_q && close};
    end
  end

  always_ff @(posedge clk) begin
    delay_burst_q <= {delay_burst_q[CLOSE_DELAY-2:0], closed};
  end

  hrs_fifo #(
      .DEPTH      (BURST_DEPTH),
      .WIDTH      ($bits(burst_t)),
      .ALMOST_FULL(BURST_ROOM)
  ) bursts (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (delay_valid_q[CLOSE_DELAY-1]),
      .fifo_push_data  (delay_burst_q[CLOSE_DELAY-1]),
      .fifo_full       (burst_full),
      .fifo_almost_full(burst_almost_full),
      .fifo_pop        (burst_pop),
      .fifo_pop_data   (burst_head),
      .fifo_empty      (burst_empty),
      .fifo_count      (burst_count)
  );

  // ==========================================================================
  // Address channel
  // ==========================================================================

  // A burst's length enters the W queue one cycle before its address
  // reaches the AW register, so that the registered W channel can offer its
  // first beat in the cycle the address is offered
  logic                   issue_valid_q;
  beat_addr_t             issue_addr_q;
  logic       [LEN_W-1:0] issue_len_q;
  logic                   issue_move;
  logic                   wjob_full;
  logic                   resp_full;

  assign issue_move = issue_valid_q && (!m_axi_awvalid || m_axi_awready);
  assign burst_pop  = !burst_empty && (!issue_valid_q || issue_move) && !wjob_full && !resp_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (burst_pop) begin
      issue_valid_q <= 1'b1;
    end else if (issue_move) begin
      issue_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_pop) begin
      issue_addr_q <= burst_head.addr;
      issue_len_q  <= burst_head.len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= '0;
      m_axi_awlen   <= '0;
    end else if (issue_move) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awaddr  <= {issue_addr_q, 5'b00000};
      m_axi_awlen   <= 8'(issue_len_q);
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = 4'b0000;
  assign m_axi_awprot  = 3'b000;

  // ==========================================================================
  // Write data
  // ==========================================================================

  logic [                LEN_W-1:0] wjob_head;
  logic                             wjob_empty;
  logic                             wjob_pop;
  logic [$clog2(OUTSTANDING+1)-1:0] wjob_count;
  logic [                LEN_W-1:0] w_count_q;
  logic                             w_load;
  logic                             w_last;

  hrs_fifo #(
      .DEPTH(OUTSTANDING),
      .WIDTH(LEN_W)
  ) wjobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (burst_pop),
      .fifo_push_data  (burst_head.len),
      .fifo_full       (wjob_full),
      .fifo_almost_full(unused_wjob_almost_full),
      .fifo_pop        (wjob_pop),
      .fifo_pop_data   (wjob_head),
      .fifo_empty      (wjob_empty),
      .fifo_count      (wjob_count)
  );

  assign w_load   = !wjob_empty && !beat_empty && (!m_axi_wvalid || m_axi_wready);
  assign w_last   = w_count_q == wjob_head;
  assign beat_pop = w_load;
  assign wjob_pop = w_load && w_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      m_axi_wlast  <= 1'b0;
      w_count_q    <= '0;
    end else if (w_load) begin
      m_axi_wvalid <= 1'b1;
      m_axi_wlast  <= w_last;
      w_count_q    <= w_last ? '0 : w_count_q + LEN_W'(1);
    end else if (m_axi_wready) begin
      m_axi_wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      m_axi_wdata <= beat_head;
    end
  end

  assign m_axi_wstrb = '1;

  // ==========================================================================
  // Responses
  // ==========================================================================

  typedef struct packed {
    beat_addr_t        addr;
    logic [COPY_W-1:0] copy;
    logic              job_last;
  } resp_t;

  resp_t                             resp_push_data;
  resp_t                             resp_head;
  logic                              resp_empty;
  logic  [$clog2(OUTSTANDING+1)-1:0] resp_count;
  logic                              b_take;
  logic                              b_error;

  assign resp_push_data = '{
          addr: burst_head.addr,
          copy: burst_head.copy,
          job_last: burst_head.job_last
      };

  hrs_fifo #(
      .DEPTH(OUTSTANDING),
      .WIDTH($bits(resp_t))
  ) responses (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (burst_pop),
      .fifo_push_data  (resp_push_data),
      .fifo_full       (resp_full),
      .fifo_almost_full(unused_resp_almost_full),
      .fifo_pop        (b_take),
      .fifo_pop_data   (resp_head),
      .fifo_empty      (resp_empty),
      .fifo_count      (resp_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
    end
  end

  assign b_take  = m_axi_bvalid && m_axi_bready;
  assign b_error = m_axi_bresp != RESP_OKAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_job_done       <= 1'b0;
      write_job_error      <= 1'b0;
      write_regs_err_valid <= 1'b0;
      write_regs_bresp     <= 1'b0;
    end else begin
      write_job_done       <= b_take && resp_head.job_last;
      write_job_error      <= b_take && b_error;
      write_regs_err_valid <= b_take && b_error;
      write_regs_bresp     <= b_take && b_error;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take && resp_head.job_last) begin
      write_job_done_copy <= resp_head.copy;
    end
    if (b_take && b_error) begin
      write_job_error_copy  <= resp_head.copy;
      write_regs_err.code   <= FERR_BRESP;
      write_regs_err.job    <= job_run[resp_head.copy].id;
      write_regs_err.detail <= {resp_head.addr, 5'b00000};
    end
  end

  // Inputs and flags watched by the checker only
  logic unused_ok;
  assign unused_ok = ^{
    m_axi_bid, beat_count, burst_count, burst_full, wjob_count, resp_count, resp_empty,
    unused_beat_almost_full, unused_wjob_almost_full, unused_resp_almost_full
  };

endmodule
