// ----------------------------------------------------------------------------
// hrs_dma_checker.sv : AXI write rules and staging assertions
// ----------------------------------------------------------------------------

module hrs_dma_checker
  import hrs_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic             [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic             [           7:0] m_axi_awlen,
    input logic             [           2:0] m_axi_awsize,
    input logic             [           1:0] m_axi_awburst,
    input logic                              m_axi_awvalid,
    input logic                              m_axi_awready,
    input logic             [AXI_DATA_W-1:0] m_axi_wdata,
    input logic             [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                              m_axi_wlast,
    input logic                              m_axi_wvalid,
    input logic                              m_axi_wready,
    input logic                              m_axi_bvalid,
    input logic                              m_axi_bready,
    input logic                              in_valid,
    input logic                              lane_valid_s5,
    input logic                              first_s1,
    input logic                              valid_s1,
    input logic                              lookup_found,
    input logic                              frame_allocate,
    input logic                              frames_full,
    input logic                              tail_valid,
    input logic                              header_push,
    input hrs_chirp_flags_t                  header_flags,
    input logic             [    SLOT_W-1:0] header_slot,
    input logic             [    W_PEAK-1:0] header_peak_bits,
    input logic                              dma_cbuf_release,
    input logic             [    SLOT_W-1:0] dma_cbuf_release_slot,
    input logic                              resp_valid,
    input logic                              resp_header,
    input logic                              resp_error
);

  localparam int MAX_OUTSTANDING = 8;
  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = 32;

  // ==========================================================================
  // Reset
  // ==========================================================================

  // The first edge of the simulation is not checked. A reset synchronizer
  // that starts at zero gives the flops behind it no reset edge, so they
  // keep their start values until that clock edge.
  logic clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  no_valid_in_reset_a :
  assert property (@(posedge clk) clocked && !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("%m: AXI valid or ready high in reset");

  // ==========================================================================
  // Address channel
  // ==========================================================================

  aw_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("%m: AW dropped or changed before ready");

  aw_length_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 8'd16)
  else $error("%m: burst of %0d beats", m_axi_awlen + 1);

  aw_fixed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
      m_axi_awaddr[4:0] == '0)
  else $error("%m: burst size, type or alignment wrong");

  aw_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * BEAT_BYTES <=
      PAGE_BYTES)
  else $error("%m: burst at %h crosses 4 KB", m_axi_awaddr);

  // ==========================================================================
  // Outstanding bursts
  // ==========================================================================

  int outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready);
    end
  end

  outstanding_a :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MAX_OUTSTANDING)
  else $error("%m: %0d bursts outstanding", outstanding);

  // ==========================================================================
  // Write data
  // ==========================================================================

  w_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("%m: W dropped or changed before ready");

  w_strobes_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("%m: partial write strobes");

  // Burst lengths in the order the address channel presents them. W data
  // never runs ahead of the AW valid of its own burst.
  logic [15:0][3:0] length_q;
  logic [3:0] present_ptr_q;
  logic [3:0] data_ptr_q;
  logic [3:0] beat_q;
  logic aw_waiting_q;
  logic aw_new;

  assign aw_new = m_axi_awvalid && !aw_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_ptr_q <= '0;
      data_ptr_q    <= '0;
      beat_q        <= '0;
      aw_waiting_q  <= 1'b0;
    end else begin
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        length_q[present_ptr_q] <= m_axi_awlen[3:0];
        present_ptr_q <= present_ptr_q + 4'd1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        beat_q <= m_axi_wlast ? 4'd0 : beat_q + 4'd1;
        if (m_axi_wlast) begin
          data_ptr_q <= data_ptr_q + 4'd1;
        end
      end
    end
  end

  w_after_aw_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> present_ptr_q != data_ptr_q || aw_new)
  else $error("%m: W data without a presented burst");

  wlast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && present_ptr_q != data_ptr_q |->
      m_axi_wlast == (beat_q == length_q[data_ptr_q]))
  else $error("%m: wlast not on the last beat of its burst");

  // ==========================================================================
  // Queues and staging
  // ==========================================================================

  // Staging, burst and header queues are FIFOs whose own bound checker
  // refuses a push while full, so a dropped beat fails there.
  frame_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) frame_allocate |-> !frames_full)
  else $error("%m: frame start with a descriptor while the frame table is full");

  // The registered full flag is the table's own state
  frame_full_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n) frames_full == tail_valid)
  else $error("%m: frame table full flag differs from the table");

  frame_table_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) frames_full);

  frame_found_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && first_s1 |-> lookup_found)
  else $error("%m: block of a frame with no descriptor");

  // Every accepted bin reaches the packer five cycles later
  bins_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##5 lane_valid_s5)
  else $error("%m: accepted bin lost in the input pipeline");

  // ==========================================================================
  // Peak bits
  // ==========================================================================

  // The peak bits of a slot are read when its header data leaves, so no
  // other chirp of the slot may push a header before the slot is released
  logic [N_SLOTS-1:0] header_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_waiting_q <= '0;
    end else begin
      if (dma_cbuf_release) header_waiting_q[dma_cbuf_release_slot] <= 1'b0;
      if (header_push) header_waiting_q[header_slot] <= 1'b1;
    end
  end

  peak_slot_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_push |-> !header_waiting_q[header_slot])
  else $error("%m: header of slot %0d pushed while its last header waits", header_slot);

  peak_bits_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_push |-> header_peak_bits < W_PEAK'(W_OUT))
  else $error("%m: peak bits %0d past the sign bit", header_peak_bits);

  peak_bits_zero_c :
  cover property (@(posedge clk) disable iff (!rst_n) header_push && header_peak_bits == '0);

  peak_bits_full_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_push && header_peak_bits == W_PEAK'(W_OUT - 1));

  // ==========================================================================
  // Coverage
  // ==========================================================================

  logic [6:0] header_kinds;

  assign header_kinds = {
    |header_flags.short_flag,
    |header_flags.long_flag,
    header_flags.misaligned,
    header_flags.late,
    header_flags.timeout,
    header_flags.ref_clip,
    |header_flags.clip
  };

  // Header flags
  flag_short_c :
  cover property (@(posedge clk) disable iff (!rst_n) header_push && header_kinds[6]);

  flag_long_c :
  cover property (@(posedge clk) disable iff (!rst_n) header_push && header_kinds[5]);

  flag_misaligned_c :
  cover property (@(posedge clk) disable iff (!rst_n) header_push && header_kinds[4]);

  flag_late_c :
  cover property (@(posedge clk) disable iff (!rst_n) header_push && header_kinds[3]);

  flag_timeout_c :
  cover property (@(posedge clk) disable iff (!rst_n) header_push && header_kinds[2]);

  flag_ref_clip_c :
  cover property (@(posedge clk) disable iff (!rst_n) header_push && header_kinds[1]);

  flag_clip_c :
  cover property (@(posedge clk) disable iff (!rst_n) header_push && header_kinds[0]);

  flags_two_c :
  cover property (@(posedge clk) disable iff (!rst_n) header_push && $countones(header_kinds) >= 2);

  // Bursts in flight
  outstanding_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == MAX_OUTSTANDING);

  // Error responses
  error_on_header_c :
  cover property (@(posedge clk) disable iff (!rst_n) resp_valid && resp_error && resp_header);

  error_on_bins_c :
  cover property (@(posedge clk) disable iff (!rst_n) resp_valid && resp_error && !resp_header);

endmodule

bind hrs_dma hrs_dma_checker dma_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_awlen          (m_axi_awlen),
    .m_axi_awsize         (m_axi_awsize),
    .m_axi_awburst        (m_axi_awburst),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wstrb          (m_axi_wstrb),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .in_valid             (in_valid),
    .lane_valid_s5        (valid_q[5]),
    .first_s1             (tag_q[1].first),
    .valid_s1             (valid_q[1]),
    .lookup_found         (lookup_found),
    .frame_allocate       (timing_desc_take),
    .frames_full          (frames_full),
    .tail_valid           (frames.entry_valid_q[frames.tail_q]),
    .header_push          (header_push),
    .header_flags         (cbuf_be_slots[tag_q[5].slot].flags),
    .header_slot          (tag_q[5].slot),
    .header_peak_bits     (peak_bits_s5),
    .dma_cbuf_release     (dma_cbuf_release),
    .dma_cbuf_release_slot(dma_cbuf_release_slot),
    .resp_valid           (resp_valid),
    .resp_header          (resp_header),
    .resp_error           (resp_error)
);
