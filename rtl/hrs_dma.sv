// ----------------------------------------------------------------------------
// hrs_dma.sv : output DMA, AXI4 write manager
// ----------------------------------------------------------------------------

module hrs_dma
  import hrs_pkg::*;
#(
    // Kept so every unit takes the build parameters alike
    /* verilator lint_off UNUSEDPARAM */
    parameter int N_CHANNELS = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter int N_LANES    = 2,
    parameter int LOG2_NMAX  = 11
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    be_en,
    // Bin-select output
    input  logic                                                    bs_dma_valid,
    input  logic            [   N_LANES-1:0][     2*W_OUT-1:0]      bs_dma_data,
    input  hrs_block_sb_t                                           bs_dma_sb,
    input  logic            [   INDEX_W-1:0]                        bs_dma_bin,
    // Slots
    input  hrs_slot_t       [   N_SLOTS-1:0]                        cbuf_be_slots,
    input  logic            [   N_SLOTS-1:0][MAX_CHANNELS-1:0][7:0] mit_dma_bursts,
    output logic                                                    dma_cbuf_release,
    output logic            [    SLOT_W-1:0]                        dma_cbuf_release_slot,
    // Frames
    input  logic                                                    timing_desc_take,
    input  logic            [          31:0]                        timing_frame_number,
    input  hrs_desc_t                                               regs_desc_head,
    output logic                                                    dma_timing_frames_full,
    input  logic                                                    timing_dma_frame_end,
    input  hrs_frame_end_t                                          timing_dma_frame_end_info,
    // AXI4 write manager
    output logic            [  AXI_ID_W-1:0]                        m_axi_awid,
    output logic            [AXI_ADDR_W-1:0]                        m_axi_awaddr,
    output logic            [           7:0]                        m_axi_awlen,
    output logic            [           2:0]                        m_axi_awsize,
    output logic            [           1:0]                        m_axi_awburst,
    output logic            [           3:0]                        m_axi_awcache,
    output logic            [           2:0]                        m_axi_awprot,
    output logic                                                    m_axi_awvalid,
    input  logic                                                    m_axi_awready,
    output logic            [AXI_DATA_W-1:0]                        m_axi_wdata,
    output logic            [AXI_STRB_W-1:0]                        m_axi_wstrb,
    output logic                                                    m_axi_wlast,
    output logic                                                    m_axi_wvalid,
    input  logic                                                    m_axi_wready,
    input  logic            [  AXI_ID_W-1:0]                        m_axi_bid,
    input  logic            [           1:0]                        m_axi_bresp,
    input  logic                                                    m_axi_bvalid,
    output logic                                                    m_axi_bready,
    // Flow control
    output logic                                                    dma_be_en,
    // Registers
    output logic                                                    dma_regs_cpl_valid,
    output hrs_completion_t                                         dma_regs_cpl,
    output logic                                                    dma_regs_cpl_irq,
    output logic                                                    dma_regs_err_valid,
    output hrs_err_rec_t                                            dma_regs_err,
    input  logic                                                    regs_dma_err_ready,
    output hrs_count_evt_t                                          dma_regs_count,
    output logic                                                    dma_regs_irq_bresp
);

  logic unused_almost_full_1;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int FRAMES = 8;
  localparam int FRAME_W = $clog2(FRAMES);
  localparam int STAGE_DEPTH = 64;
  localparam int BURST_DEPTH = 16;
  localparam int STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int BURST_CNT_W = $clog2(BURST_DEPTH + 1);
  localparam int BURST_W = (AXI_ADDR_W - 5) + 4 + FRAME_W + 12;
  localparam int ERR_DEPTH = 4;

  // The enable falls with this much room left. Up to eight bins per lane are
  // still in the input pipeline or on their way when it reaches the units,
  // and eight bins make at most four beats and four bursts.
  localparam int STAGE_MARGIN = 8;
  localparam int BURST_MARGIN = 8;

  // ==========================================================================
  // Input pipeline
  // ==========================================================================

  typedef struct packed {
    logic              first;
    logic              last;
    logic              chirp_last;
    logic [SLOT_W-1:0] slot;
    logic [1:0]        position;
  } tag_t;

  hrs_chirp_rec_t                                 in_rec;
  tag_t                                           in_tag;
  logic                                           in_valid;
  logic                                           in_first;

  logic           [5:1]                           valid_q;
  tag_t           [5:1]                           tag_q;
  logic           [5:1][N_LANES-1:0][2*W_OUT-1:0] data_q;
  logic                                           header_push;

  assign in_rec   = cbuf_be_slots[bs_dma_sb.slot].rec;
  assign in_valid = be_en && bs_dma_valid;
  assign in_first = in_valid && bs_dma_sb.first;

  // Beat position counts from BIN_FIRST
  always_comb begin
    in_tag.first      = bs_dma_sb.first;
    in_tag.last       = bs_dma_sb.last;
    in_tag.chirp_last = bs_dma_sb.chirp_last;
    in_tag.slot       = bs_dma_sb.slot;
    in_tag.position   = bs_dma_bin[1:0] - in_rec.bin_first[1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tag_q[1]  <= in_tag;
      data_q[1] <= bs_dma_data;
    end
    for (int s = 2; s <= 5; s++) begin
      if (valid_q[s-1]) begin
        tag_q[s]  <= tag_q[s-1];
        data_q[s] <= data_q[s-1];
      end
    end
  end

  // ==========================================================================
  // Peak bits
  // ==========================================================================

  // A component needs L bits beside its sign when it lies in -2^L to
  // 2^L - 1, which is the length of the component XOR its sign. The OR of
  // those words over a chirp has the chirp's PEAK_BITS as its length.
  logic [  W_OUT-1:0]             peak_part_s4;
  logic [  W_OUT-1:0]             peak_mask_s4;
  logic [  W_OUT-1:0]             peak_mask_s5;
  logic [  W_OUT-1:0]             peak_chirp_q;
  logic [  W_OUT-1:0]             peak_total_s5;
  logic [ W_PEAK-1:0]             peak_bits_s5;
  logic [N_SLOTS-1:0][W_PEAK-1:0] slot_peak_bits_q;

  always_comb begin
    peak_mask_s4 = '0;
    for (int l = 0; l < N_LANES; l++) begin
      for (int part = 0; part < 2; part++) begin
        peak_part_s4 = data_q[4][l][part*W_OUT+:W_OUT];
        peak_mask_s4 |= peak_part_s4 ^ {W_OUT{peak_part_s4[W_OUT-1]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      peak_mask_s5 <= peak_mask_s4;
    end
  end

  // The chirp's last bin closes its total and starts the next chirp at zero
  assign peak_total_s5 = peak_chirp_q | peak_mask_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_chirp_q <= '0;
    end else if (valid_q[5]) begin
      peak_chirp_q <= header_push ? '0 : peak_total_s5;
    end
  end

  always_comb begin
    peak_bits_s5 = '0;
    for (int b = 0; b < W_OUT; b++) begin
      if (peak_total_s5[b]) begin
        peak_bits_s5 = W_PEAK'(b + 1);
      end
    end
  end

  // Kept by slot until the header is written. The header's data leaves at
  // least two cycles after its push, and the slot is taken by another chirp
  // only after that data has left, so the value read is always final.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_peak_bits_q <= '0;
    end else if (header_push) begin
      slot_peak_bits_q[tag_q[5].slot] <= peak_bits_s5;
    end
  end

  // ==========================================================================
  // Block addresses
  // ==========================================================================

  logic      [         31:0]       frame_s1;
  logic      [         15:0]       chirp_s1;
  logic      [CHANNEL_W-1:0]       group_s1;
  logic      [  FRAME_W-1:0]       frame_index_s2;
  logic      [         15:0]       chirp_s2;
  logic      [CHANNEL_W-1:0]       group_s2;
  logic      [  FRAME_W-1:0]       frame_index_s3;
  logic      [         15:0]       chirp_s3;
  logic      [CHANNEL_W-1:0]       group_s3;
  logic      [         31:6]       chirp_stride_s3;
  logic      [         31:5]       channel_stride_s3;
  logic      [         31:6]       base_s3;
  logic      [  FRAME_W-1:0]       frame_index_s4;
  logic      [         11:0]       chirp_s4;
  logic      [         31:0]       chirp_low_s4;
  logic      [         23:0]       chirp_high_s4;
  logic      [         31:0]       base_s4;
  logic      [         31:0]       base_after_header_s4;
  logic      [  N_LANES-1:0][31:0] channel_offset_s4;
  logic      [  FRAME_W-1:0]       frame_index_s5;
  logic      [         11:0]       chirp_s5;
  logic      [         31:0]       chirp_addr_s5;
  logic      [  N_LANES-1:0][31:0] channel_addr_s5;

  logic                            lookup_found;
  logic      [  FRAME_W-1:0]       lookup_index;
  hrs_desc_t                       desc_s2;

  always_ff @(posedge clk) begin
    if (in_first) begin
      frame_s1 <= in_rec.frame;
      chirp_s1 <= in_rec.chirp;
      group_s1 <= bs_dma_sb.group;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1] && tag_q[1].first) begin
      frame_index_s2 <= lookup_index;
      chirp_s2       <= chirp_s1;
      group_s2       <= group_s1;
    end
  end

  // The descriptor is registered before the products, so the table read and
  // the multipliers fall in different cycles. Stride bits below the
  // alignment are ignored.
  always_ff @(posedge clk) begin
    if (valid_q[2] && tag_q[2].first) begin
      frame_index_s3    <= frame_index_s2;
      chirp_s3          <= chirp_s2;
      group_s3          <= group_s2;
      chirp_stride_s3   <= desc_s2.chirp_stride[31:6];
      channel_stride_s3 <= desc_s2.channel_stride[31:5];
      base_s3           <= desc_s2.base[31:6];
    end
  end

  // The chirp product is split in two 8 x 32 halves, summed one stage later
  always_ff @(posedge clk) begin
    if (valid_q[3] && tag_q[3].first) begin
      frame_index_s4       <= frame_index_s3;
      chirp_s4             <= chirp_s3[11:0];
      chirp_low_s4         <= 32'(chirp_s3[7:0] * {chirp_stride_s3, 6'b000000});
      chirp_high_s4        <= 24'(chirp_s3[15:8] * {chirp_stride_s3[23:6], 6'b000000});
      base_s4              <= {base_s3, 6'b000000};
      base_after_header_s4 <= {base_s3 + 26'd1, 6'b000000};
      for (int l = 0; l < N_LANES; l++) begin
        channel_offset_s4[l] <= 32'((CHANNEL_W + 1)'(group_s3 * N_LANES + l) *
                                    {channel_stride_s3, 5'b00000});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4] && tag_q[4].first) begin
      frame_index_s5 <= frame_index_s4;
      chirp_s5       <= chirp_s4;
      chirp_addr_s5  <= chirp_low_s4 + {chirp_high_s4, 8'h00} + base_s4;
      for (int l = 0; l < N_LANES; l++) begin
        channel_addr_s5[l] <= chirp_low_s4 + {chirp_high_s4, 8'h00} + base_after_header_s4 +
            channel_offset_s4[l];
      end
    end
  end

  // ==========================================================================
  // Frames
  // ==========================================================================

  logic                  frames_full;
  logic                  resp_valid;
  logic                  resp_header;
  logic                  resp_error;
  logic [   FRAME_W-1:0] resp_frame_index;
  logic [          11:0] resp_chirp;
  logic [AXI_ADDR_W-1:0] resp_addr;
  logic [          31:0] resp_frame;

  hrs_dma_frames #(
      .FRAMES(FRAMES)
  ) frames (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .timing_desc_take         (timing_desc_take),
      .timing_frame_number      (timing_frame_number),
      .regs_desc_head           (regs_desc_head),
      .frames_full              (frames_full),
      .timing_dma_frame_end     (timing_dma_frame_end),
      .timing_dma_frame_end_info(timing_dma_frame_end_info),
      .frames_lookup_number     (frame_s1),
      .frames_lookup_found      (lookup_found),
      .frames_lookup_index      (lookup_index),
      .frames_desc_index        (frame_index_s2),
      .frames_desc              (desc_s2),
      .frames_number_index      (resp_frame_index),
      .frames_number            (resp_frame),
      .frames_resp_valid        (resp_valid),
      .frames_resp_index        (resp_frame_index),
      .frames_resp_header       (resp_header),
      .frames_resp_error        (resp_error),
      .dma_regs_cpl_valid       (dma_regs_cpl_valid),
      .dma_regs_cpl             (dma_regs_cpl),
      .dma_regs_cpl_irq         (dma_regs_cpl_irq)
  );

  assign dma_timing_frames_full = frames_full;

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic [N_LANES-1:0]                  lane_beat_pop;
  logic [N_LANES-1:0][ AXI_DATA_W-1:0] lane_beat_data;
  logic [N_LANES-1:0]                  lane_beat_empty;
  logic [N_LANES-1:0][STAGE_CNT_W-1:0] lane_beat_count;
  logic [N_LANES-1:0]                  lane_burst_pop;
  logic [N_LANES-1:0][    BURST_W-1:0] lane_burst_data;
  logic [N_LANES-1:0]                  lane_burst_empty;
  logic [N_LANES-1:0][BURST_CNT_W-1:0] lane_burst_count;
  logic [N_LANES-1:0]                  lane_burst_push;

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    hrs_dma_lane #(
        .STAGE_DEPTH(STAGE_DEPTH),
        .BURST_DEPTH(BURST_DEPTH),
        .FRAME_W    (FRAME_W),
        .BURST_W    (BURST_W)
    ) lane (
        .clk                (clk),
        .rst_n              (rst_n),
        .lane_valid_s5      (valid_q[5]),
        .lane_data_s5       (data_q[5][l]),
        .lane_position_s5   (tag_q[5].position),
        .lane_first_s5      (tag_q[5].first),
        .lane_last_s5       (tag_q[5].last),
        .lane_chan_addr_s5  (channel_addr_s5[l]),
        .lane_frame_index_s5(frame_index_s5),
        .lane_chirp_s5      (chirp_s5),
        .lane_beat_pop      (lane_beat_pop[l]),
        .lane_beat_data     (lane_beat_data[l]),
        .lane_beat_empty    (lane_beat_empty[l]),
        .lane_beat_count    (lane_beat_count[l]),
        .lane_burst_pop     (lane_burst_pop[l]),
        .lane_burst_data    (lane_burst_data[l]),
        .lane_burst_empty   (lane_burst_empty[l]),
        .lane_burst_count   (lane_burst_count[l]),
        .lane_burst_push    (lane_burst_push[l])
    );
  end

  // ==========================================================================
  // Bursts
  // ==========================================================================

  logic err_full;

  assign header_push = valid_q[5] && tag_q[5].last && tag_q[5].chirp_last;

  hrs_dma_burst #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX),
      .FRAME_W  (FRAME_W),
      .BURST_W  (BURST_W)
  ) burst (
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
      .header_addr          (chirp_addr_s5),
      .header_slot          (tag_q[5].slot),
      .header_frame_index   (frame_index_s5),
      .header_chirp         (chirp_s5),
      .header_peak_bits     (slot_peak_bits_q),
      .cbuf_be_slots        (cbuf_be_slots),
      .mit_dma_bursts       (mit_dma_bursts),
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
      .resp_hold            (err_full),
      .resp_valid           (resp_valid),
      .resp_header          (resp_header),
      .resp_error           (resp_error),
      .resp_frame_index     (resp_frame_index),
      .resp_chirp           (resp_chirp),
      .resp_addr            (resp_addr)
  );

  // ==========================================================================
  // Errors, counters and interrupt
  // ==========================================================================

  hrs_err_rec_t                           err_record;
  logic                                   err_push;
  logic                                   err_empty;
  logic         [$clog2(ERR_DEPTH+1)-1:0] err_count;

  assign err_push = resp_valid && resp_error;

  always_comb begin
    err_record        = '0;
    err_record.code   = ERR_BRESP;
    err_record.frame  = resp_frame[11:0];
    err_record.chirp  = resp_chirp;
    err_record.detail = resp_addr;
  end

  hrs_fifo #(
      .DEPTH(ERR_DEPTH),
      .WIDTH($bits(hrs_err_rec_t))
  ) errors (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (err_push),
      .fifo_push_data  (err_record),
      .fifo_full       (err_full),
      .fifo_almost_full(unused_almost_full_1),
      .fifo_pop        (dma_regs_err_valid && regs_dma_err_ready),
      .fifo_pop_data   (dma_regs_err),
      .fifo_empty      (err_empty),
      .fifo_count      (err_count)
  );

  assign dma_regs_err_valid = !err_empty;

  always_comb begin
    dma_regs_count         = '0;
    dma_regs_count.written = resp_valid && resp_header;
    dma_regs_count.bresp   = resp_valid && resp_error;
  end

  assign dma_regs_irq_bresp = resp_valid && resp_error;

  // ==========================================================================
  // Back-end enable
  // ==========================================================================

  logic room;

  always_comb begin
    room = 1'b1;
    for (int l = 0; l < N_LANES; l++) begin
      if (lane_beat_count[l] >= STAGE_CNT_W'(STAGE_DEPTH - STAGE_MARGIN) ||
          lane_burst_count[l] >= BURST_CNT_W'(BURST_DEPTH - BURST_MARGIN)) begin
        room = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_be_en <= 1'b0;
    end else begin
      dma_be_en <= room;
    end
  end

  // Flags watched by the checker, and fields the DMA has no use for
  logic unused_ok;
  assign unused_ok = ^{m_axi_bid, bs_dma_sb.log2n, bs_dma_sb.exponent, bs_dma_sb.fit_id,
                       bs_dma_bin[INDEX_W-1:2], in_rec, lookup_found, desc_s2, frames_full,
                       resp_frame, err_count};

endmodule
