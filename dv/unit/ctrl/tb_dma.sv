// ----------------------------------------------------------------------------
// tb_dma.sv : output DMA against a stalling AXI memory model
// ----------------------------------------------------------------------------

module tb_dma
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2,
    parameter int LOG2_NMAX  = 11,
    parameter int N_FRAMES   = 8,
    parameter int WATCHDOG   = 2_000_000
);

  localparam int GROUPS = N_CHANNELS / N_LANES;
  localparam int R_C = W_WIN + LOG2_NMAX - W_OUT;
  localparam logic [31:0] ERR_LO = 32'h0030_0000;
  localparam logic [31:0] ERR_HI = 32'h0030_4000;
  localparam int unsigned BEAT_MASK = 32'h07FF_FFFF;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic                                                    bs_dma_valid;
  logic            [   N_LANES-1:0][     2*W_OUT-1:0]      bs_dma_data;
  hrs_block_sb_t                                           bs_dma_sb;
  logic            [   INDEX_W-1:0]                        bs_dma_bin;
  hrs_slot_t       [   N_SLOTS-1:0]                        cbuf_be_slots;
  logic            [   N_SLOTS-1:0][MAX_CHANNELS-1:0][7:0] mit_dma_bursts;
  logic                                                    dma_cbuf_release;
  logic            [    SLOT_W-1:0]                        dma_cbuf_release_slot;
  logic                                                    timing_desc_take;
  logic            [          31:0]                        timing_frame_number;
  hrs_desc_t                                               regs_desc_head;
  logic                                                    dma_timing_frames_full;
  logic                                                    timing_dma_frame_end;
  hrs_frame_end_t                                          timing_dma_frame_end_info;
  logic            [  AXI_ID_W-1:0]                        m_axi_awid;
  logic            [AXI_ADDR_W-1:0]                        m_axi_awaddr;
  logic            [           7:0]                        m_axi_awlen;
  logic            [           2:0]                        m_axi_awsize;
  logic            [           1:0]                        m_axi_awburst;
  logic            [           3:0]                        m_axi_awcache;
  logic            [           2:0]                        m_axi_awprot;
  logic                                                    m_axi_awvalid;
  logic                                                    m_axi_awready;
  logic            [AXI_DATA_W-1:0]                        m_axi_wdata;
  logic            [AXI_STRB_W-1:0]                        m_axi_wstrb;
  logic                                                    m_axi_wlast;
  logic                                                    m_axi_wvalid;
  logic                                                    m_axi_wready;
  logic            [  AXI_ID_W-1:0]                        m_axi_bid;
  logic            [           1:0]                        m_axi_bresp;
  logic                                                    m_axi_bvalid;
  logic                                                    m_axi_bready;
  logic                                                    dma_be_en;
  logic                                                    dma_regs_cpl_valid;
  hrs_completion_t                                         dma_regs_cpl;
  logic                                                    dma_regs_cpl_irq;
  logic                                                    dma_regs_err_valid;
  hrs_err_rec_t                                            dma_regs_err;
  logic                                                    regs_dma_err_ready;
  hrs_count_evt_t                                          dma_regs_count;
  logic                                                    dma_regs_irq_bresp;

  hrs_dma #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .be_en                    (dma_be_en),
      .bs_dma_valid             (bs_dma_valid),
      .bs_dma_data              (bs_dma_data),
      .bs_dma_sb                (bs_dma_sb),
      .bs_dma_bin               (bs_dma_bin),
      .cbuf_be_slots            (cbuf_be_slots),
      .mit_dma_bursts           (mit_dma_bursts),
      .dma_cbuf_release         (dma_cbuf_release),
      .dma_cbuf_release_slot    (dma_cbuf_release_slot),
      .timing_desc_take         (timing_desc_take),
      .timing_frame_number      (timing_frame_number),
      .regs_desc_head           (regs_desc_head),
      .dma_timing_frames_full   (dma_timing_frames_full),
      .timing_dma_frame_end     (timing_dma_frame_end),
      .timing_dma_frame_end_info(timing_dma_frame_end_info),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awcache            (m_axi_awcache),
      .m_axi_awprot             (m_axi_awprot),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .dma_be_en                (dma_be_en),
      .dma_regs_cpl_valid       (dma_regs_cpl_valid),
      .dma_regs_cpl             (dma_regs_cpl),
      .dma_regs_cpl_irq         (dma_regs_cpl_irq),
      .dma_regs_err_valid       (dma_regs_err_valid),
      .dma_regs_err             (dma_regs_err),
      .regs_dma_err_ready       (regs_dma_err_ready),
      .dma_regs_count           (dma_regs_count),
      .dma_regs_irq_bresp       (dma_regs_irq_bresp)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int unsigned seed;
  int errors = 0;
  int stall_percent;
  int aw_stall_percent;
  int w_stall_percent;
  bit debug = $test$plusargs("debug");

  // Expected and written memory, one 256-bit beat per 32-byte address
  logic [AXI_DATA_W-1:0] expect_mem[int unsigned];
  logic [AXI_DATA_W-1:0] memory[int unsigned];
  int beat_chirp[int unsigned];  // beat address to chirp id
  bit beat_is_header[int unsigned];
  int chirp_beats_expected[int];
  int chirp_beats_issued[int];
  bit chirp_header_issued[int];
  int chirp_slot[int];
  int slot_chirp[N_SLOTS];
  bit slot_busy[N_SLOTS];
  bit error_beat[int unsigned];

  // Expected completions
  hrs_completion_t cpl_expect[$];
  int frame_errors[int];
  int frame_of_chirp[int];
  int written_pulses = 0;
  int bresp_pulses = 0;
  int err_records = 0;
  int cpl_seen = 0;
  int error_bursts = 0;
  int chirps_sent = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // ==========================================================================
  // AXI memory model
  // ==========================================================================

  typedef struct {
    logic [31:0] addr;
    int          len;
  } aw_t;

  aw_t aw_queue[$];
  logic [AXI_DATA_W-1:0] w_beats[$];
  int w_bursts_done = 0;
  aw_t b_queue[$];
  int b_delay[$];
  int outstanding = 0;
  bit b_hold = 1'b0;
  bit b_block = 1'b0;
  int cycle = 0;

  // Burst W beats land once the matching AW is known
  task automatic commit_writes();
    while (aw_queue.size() > 0 && w_bursts_done > 0) begin
      aw_t aw;
      aw = aw_queue.pop_front();
      w_bursts_done--;
      for (int b = 0; b <= aw.len; b++) begin
        int unsigned beat;
        beat = ((aw.addr >> 5) + b) & BEAT_MASK;
        if (aw.addr >= ERR_LO && aw.addr < ERR_HI) begin
          error_beat[beat] = 1'b1;
        end else begin
          memory[beat] = w_beats[0];
        end
        void'(w_beats.pop_front());
      end
      b_queue.push_back(aw);
      b_delay.push_back(cycle + ($urandom % 20));
    end
  endtask

  int w_count = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && m_axi_awvalid && m_axi_awready) begin
      aw_t aw;
      int unsigned beat;
      aw.addr = m_axi_awaddr;
      aw.len  = int'(m_axi_awlen);
      if (m_axi_awlen > 15) fail($sformatf("awlen %0d over 15", m_axi_awlen));
      if (m_axi_awsize != 3'd5) fail("awsize not 5");
      if (m_axi_awburst != 2'b01) fail("awburst not INCR");
      if (m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000 || m_axi_awid != '0)
        fail("fixed AW field wrong");
      if (m_axi_awaddr[4:0] != 0) fail("unaligned burst");
      if ((m_axi_awaddr & 32'hFFF) + (m_axi_awlen + 1) * 32 > 4096)
        fail($sformatf("burst at %h crosses 4 KB", m_axi_awaddr));
      outstanding++;
      if (outstanding > 8) fail("more than eight bursts outstanding");
      beat = m_axi_awaddr >> 5;
      if (debug) $display("%0t AW %h len %0d", $time, m_axi_awaddr, m_axi_awlen);
      if (!beat_chirp.exists(beat)) begin
        fail($sformatf("burst at %h outside every chirp", m_axi_awaddr));
      end else if (beat_is_header[beat]) begin
        if (chirp_beats_issued[beat_chirp[beat]] != chirp_beats_expected[beat_chirp[beat]])
          fail($sformatf(
               "header at %h before its bins were issued (%0d of %0d beats)",
               m_axi_awaddr,
               chirp_beats_issued[beat_chirp[beat]],
               chirp_beats_expected[beat_chirp[beat]]
               ));
        if (m_axi_awlen != 1) fail("header burst not two beats");
        chirp_header_issued[beat_chirp[beat]] = 1'b1;
      end else begin
        chirp_beats_issued[beat_chirp[beat]] += aw.len + 1;
      end
      if (m_axi_awaddr >= ERR_LO && m_axi_awaddr < ERR_HI) begin
        error_bursts++;
        frame_errors[frame_of_chirp[beat_chirp[beat]]]++;
      end
      aw_queue.push_back(aw);
    end
    if (rst_n && m_axi_wvalid && m_axi_wready) begin
      if (m_axi_wstrb != '1) fail("partial strobes");
      w_beats.push_back(m_axi_wdata);
      w_count++;
      if (m_axi_wlast) begin
        w_bursts_done++;
        w_count = 0;
      end
    end
    commit_writes();
    if (rst_n && m_axi_bvalid && m_axi_bready) begin
      b_hold = 1'b0;
      void'(b_queue.pop_front());
      void'(b_delay.pop_front());
      outstanding--;
    end
  end

  always @(posedge clk) begin
    if (debug && $time < 0)
      $display(
          "%0t v %b en %b inv %b s5 first %0d last %0d pos %0d push %0d close %0d",
          $time,
          dut.valid_q,
          dma_be_en,
          bs_dma_valid,
          dut.tag_q[5].first,
          dut.tag_q[5].last,
          dut.tag_q[5].position,
          dut.g_lane[0].lane.beat_push,
          dut.g_lane[0].lane.burst_close
      );
  end

  // Lengths of W bursts against their AW, paired in order
  int aw_len_seen[$];
  int w_len_seen[$];
  int w_beat_in_burst = 0;
  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready) aw_len_seen.push_back(int'(m_axi_awlen));
    if (rst_n && m_axi_wvalid && m_axi_wready) begin
      if (m_axi_wlast) begin
        w_len_seen.push_back(w_beat_in_burst);
        w_beat_in_burst = 0;
      end else begin
        w_beat_in_burst++;
      end
    end
    while (aw_len_seen.size() > 0 && w_len_seen.size() > 0) begin
      if (aw_len_seen[0] != w_len_seen[0])
        fail($sformatf("W burst of %0d beats for awlen %0d", w_len_seen[0] + 1, aw_len_seen[0]));
      void'(aw_len_seen.pop_front());
      void'(w_len_seen.pop_front());
    end
  end

  always @(negedge clk) begin
    m_axi_awready <= ($urandom % 100) >= aw_stall_percent;
    m_axi_wready <= ($urandom % 100) >= w_stall_percent;
    regs_dma_err_ready <= ($urandom % 4) != 0;
    if (b_hold) begin
      m_axi_bvalid <= 1'b1;
    end else if (!b_block && b_queue.size() > 0 && b_delay[0] <= cycle &&
                 ($urandom % 100) >= stall_percent) begin
      m_axi_bvalid <= 1'b1;
      m_axi_bresp  <= (b_queue[0].addr >= ERR_LO && b_queue[0].addr < ERR_HI) ? 2'b10 : 2'b00;
      m_axi_bid    <= '0;
      b_hold = 1'b1;
    end else begin
      m_axi_bvalid <= 1'b0;
    end
  end

  // ==========================================================================
  // DUT outputs
  // ==========================================================================

  int stall_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!dma_be_en && cycle > 20) stall_cycles++;
      if (dma_cbuf_release) begin
        if (!slot_busy[dma_cbuf_release_slot]) fail("release of a free slot");
        else if (!chirp_header_issued[slot_chirp[dma_cbuf_release_slot]] &&
                 !(m_axi_awvalid && beat_is_header.exists(
                m_axi_awaddr >> 5
            ) && beat_chirp[m_axi_awaddr>>5] == slot_chirp[dma_cbuf_release_slot]))
          fail("release before the header was issued");
        slot_busy[dma_cbuf_release_slot] = 1'b0;
      end
      if (dma_regs_count.written) written_pulses++;
      if (dma_regs_count.bresp) bresp_pulses++;
      if (dma_regs_err_valid && regs_dma_err_ready) begin
        err_records++;
        if (dma_regs_err.code != ERR_BRESP) fail("error record code not BRESP");
        if (dma_regs_err.detail < ERR_LO || dma_regs_err.detail >= ERR_HI)
          fail($sformatf("error record detail %h outside the error range", dma_regs_err.detail));
        else if (!beat_chirp.exists(dma_regs_err.detail >> 5))
          fail($sformatf("error record detail %h is no beat of a chirp", dma_regs_err.detail));
        else if (dma_regs_err.chirp != 12'(number_of_chirp[beat_chirp[dma_regs_err.detail>>5]]) ||
                 dma_regs_err.frame != 12'(frame_of_chirp[beat_chirp[dma_regs_err.detail>>5]]))
          fail($sformatf(
               "error record frame %0d chirp %0d, burst at %h belongs to frame %0d chirp %0d",
               dma_regs_err.frame,
               dma_regs_err.chirp,
               dma_regs_err.detail,
               frame_of_chirp[beat_chirp[dma_regs_err.detail>>5]],
               number_of_chirp[beat_chirp[dma_regs_err.detail>>5]]
               ));
      end
      if (dma_regs_cpl_valid) begin
        hrs_completion_t want;
        cpl_seen++;
        if (cpl_expect.size() == 0) begin
          fail("completion with none expected");
        end else begin
          want = cpl_expect.pop_front();
          want.errors = 16'(frame_errors[int'(want.frame)]);
          if (dma_regs_cpl !== want)
            fail($sformatf("completion %p, expected %p", dma_regs_cpl, want));
          if (!dma_regs_cpl_irq) fail("completion irq low");
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Bits a bin component needs beside its sign
  function automatic int component_bits(input logic [W_OUT-1:0] value);
    logic [W_OUT-1:0] magnitude;
    int bits;
    magnitude = value[W_OUT-1] ? ~value : value;
    bits = 0;
    for (int b = 0; b < W_OUT; b++) if (magnitude[b]) bits = b + 1;
    return bits;
  endfunction

  function automatic logic [31:0] header_word(input hrs_slot_t slot,
                                              input logic [MAX_CHANNELS-1:0][7:0] bursts,
                                              input int w, input int kept, input int peak);
    hrs_chirp_rec_t rec;
    logic [31:0] word;
    rec  = slot.rec;
    word = '0;
    case (w)
      0: word = rec.frame;
      1: word = {8'(slot.exp_chirp + R_C), rec.log2n, slot.fit.decision, rec.profile, rec.chirp};
      2: word = {4'h0, 12'(kept), 4'h0, rec.samples};
      3: word = {11'h0, rec.window_bank, rec.basis_bank, rec.order, 5'h0, rec.bin_first};
      4:
      word = {
        slot.flags.clip,
        4'h0,
        slot.flags.ref_clip,
        slot.flags.timeout,
        slot.flags.late,
        slot.flags.misaligned,
        slot.flags.long_flag,
        slot.flags.short_flag
      };
      5: word = {16'h0, slot.fit.rms};
      6: word = {slot.fit.jumps, slot.fit.hold_count};
      7: word = {slot.fit.fit_id, 7'h0, slot.fit.reject_cause};
      8, 9, 10, 11: word = bursts[4*(w-8)+:4];
      12: word = slot.fit.residual;
      13: word = 32'(peak);
      default: word = '0;
    endcase
    return word;
  endfunction

  task automatic drive_idle();
    bs_dma_valid = 1'b0;
    bs_dma_data  = 'x;
    bs_dma_sb    = 'x;
    bs_dma_bin   = 'x;
  endtask

  // One bin; held until the enable takes it
  task automatic send_bin(input hrs_block_sb_t sb, input int bin,
                          input logic [N_LANES-1:0][2*W_OUT-1:0] data);
    bs_dma_valid = 1'b1;
    bs_dma_sb    = sb;
    bs_dma_bin   = INDEX_W'(bin);
    bs_dma_data  = data;
    while (!dma_be_en) @(negedge clk);
    @(negedge clk);
    drive_idle();
  endtask

  int chirp_id = 0;
  int number_of_chirp[int];  // chirp id to chirp number in its frame

  task automatic send_chirp(input int frame, input int chirp, input hrs_desc_t desc);
    hrs_slot_t slot;
    logic [MAX_CHANNELS-1:0][7:0] bursts;
    int slot_index;
    int log2n, n, first, count, kept, beats;
    logic [31:0] a;
    logic [AXI_DATA_W-1:0] header;
    logic [N_LANES-1:0][2*W_OUT-1:0] chirp_bins[$];
    int shift, peak;

    // Free slot
    slot_index = -1;
    while (slot_index < 0) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        if (!slot_busy[s] && slot_index < 0) slot_index = s;
      end
      if (slot_index < 0) @(negedge clk);
    end

    // Record
    log2n = MIN_LOG2N + ($urandom % (LOG2_NMAX - MIN_LOG2N + 1));
    n = 1 << log2n;
    case ($urandom % 4)
      0: first = 0;
      1: first = n - 4 * (1 + $urandom % 3) - ($urandom % 4);
      default: first = $urandom % n;
    endcase
    count = 4 * (1 + ($urandom % ((($urandom % 3) == 0) ? 8 : n / 4)));
    kept  = count < n - first ? count : n - first;
    slot  = '0;
    for (int b = 0; b < $bits(hrs_slot_t); b += 32) slot[b+:32] = $urandom;
    slot.rec.frame = frame;
    slot.rec.chirp = 16'(chirp);
    slot.rec.log2n = LOG2N_W'(log2n);
    slot.rec.bin_first = INDEX_W'(first);
    slot.rec.bin_count = SAMPLE_W'(count);
    slot.exp_chirp = -W_EXP'(3 + $urandom % 18);
    for (int c = 0; c < MAX_CHANNELS; c++) bursts[c] = 8'($urandom);

    // Bins of every group, scaled so that the peak bits take every value
    // from 0 (all components 0 or -1) to W_OUT - 1
    case (chirp_id % 4)
      0: shift = 0;
      1: shift = W_OUT - 1;
      default: shift = $urandom % W_OUT;
    endcase
    peak = 0;
    for (int k = 0; k < GROUPS * kept; k++) begin
      logic [N_LANES-1:0][2*W_OUT-1:0] data;
      for (int l = 0; l < N_LANES; l++) begin
        for (int part = 0; part < 2; part++) begin
          data[l][part*W_OUT+:W_OUT] = W_OUT'($signed($urandom) >>> shift);
          if (component_bits(data[l][part*W_OUT+:W_OUT]) > peak)
            peak = component_bits(data[l][part*W_OUT+:W_OUT]);
        end
      end
      chirp_bins.push_back(data);
    end

    // Expected image
    a = {desc.base[31:6], 6'b0} + 32'(chirp) * {desc.chirp_stride[31:6], 6'b0};
    beats = (kept + 3) / 4;
    chirp_beats_expected[chirp_id] = beats * N_CHANNELS;
    chirp_beats_issued[chirp_id] = 0;
    chirp_header_issued[chirp_id] = 1'b0;
    frame_of_chirp[chirp_id] = frame;
    number_of_chirp[chirp_id] = chirp;
    for (int w = 0; w < 16; w++) header[32*(w%8)+:32] = 0;
    for (int h = 0; h < 2; h++) begin
      for (int w = 0; w < 8; w++) header[32*w+:32] = header_word(slot, bursts, 8 * h + w, kept, peak);
      expect_mem[((a>>5)+h)&BEAT_MASK] = header;
      beat_chirp[((a>>5)+h)&BEAT_MASK] = chirp_id;
      beat_is_header[((a>>5)+h)&BEAT_MASK] = 1'b1;
    end

    slot_busy[slot_index] = 1'b1;
    slot_chirp[slot_index] = chirp_id;
    cbuf_be_slots[slot_index] = slot;
    mit_dma_bursts[slot_index] = bursts;

    // Blocks, groups in order
    for (int g = 0; g < GROUPS; g++) begin
      logic [N_LANES-1:0][AXI_DATA_W-1:0] beat;
      logic [31:0] chan_addr[N_LANES];
      for (int l = 0; l < N_LANES; l++) begin
        chan_addr[l] = a + 64 + (g * N_LANES + l) * {desc.channel_stride[31:5], 5'b0};
      end
      beat = '0;
      if (debug)
        $display(
            "%0t block frame %0d chirp %0d group %0d first %0d kept %0d slot %0d",
            $time,
            frame,
            chirp,
            g,
            first,
            kept,
            slot_index
        );
      if (($urandom % 3) == 0) repeat ($urandom % 6) @(negedge clk);
      for (int i = 0; i < kept; i++) begin
        hrs_block_sb_t sb;
        logic [N_LANES-1:0][2*W_OUT-1:0] data;
        data = chirp_bins[g*kept+i];
        sb = '0;
        sb.first = i == 0;
        sb.last = i == kept - 1;
        sb.chirp_last = g == GROUPS - 1;
        sb.slot = SLOT_W'(slot_index);
        sb.group = CHANNEL_W'(g);
        sb.log2n = LOG2N_W'(log2n);
        for (int l = 0; l < N_LANES; l++) begin
          beat[l][64*(i%4)+:64] = data[l];
          if (i % 4 == 3 || i == kept - 1) begin
            int unsigned addr;
            addr = ((chan_addr[l] >> 5) + i / 4) & BEAT_MASK;
            expect_mem[addr] = beat[l];
            beat_chirp[addr] = chirp_id;
            beat_is_header[addr] = 1'b0;
            beat[l] = '0;
          end
        end
        send_bin(sb, first + i, data);
        if (($urandom % 16) == 0) @(negedge clk);
      end
    end
    chirps_sent++;
    chirp_id++;
  endtask

  // ==========================================================================
  // Frame starts
  // ==========================================================================

  localparam int TABLE_FRAMES = 8;

  // Frames with a descriptor whose completion record has not been pushed.
  // A record pushed in this cycle is still in cpl_expect until the monitor
  // sees it at the next edge.
  function automatic int frames_awaiting();
    return cpl_expect.size() - int'(dma_regs_cpl_valid);
  endfunction

  // Chirp timing's frame start, at a negative edge. The frame takes the
  // offered descriptor unless eight frames await completion. Returns
  // whether it took one.
  task automatic frame_start(input int number, input bit offered, input hrs_desc_t desc,
                             output bit taken);
    bit full;
    full = frames_awaiting() >= TABLE_FRAMES;
    if (dma_timing_frames_full !== full)
      fail($sformatf(
           "frame %0d: table full flag %b with %0d frames awaiting completion",
           number,
           dma_timing_frames_full,
           frames_awaiting()
           ));
    taken               = offered && !full;
    timing_desc_take    = taken;
    timing_frame_number = 32'(number);
    regs_desc_head      = desc;
    @(negedge clk);
    timing_desc_take = 1'b0;
  endtask

  task automatic frame_end(input int number, input int opened, input int dropped);
    timing_dma_frame_end = 1'b1;
    timing_dma_frame_end_info.frame = 32'(number);
    timing_dma_frame_end_info.opened = 16'(opened);
    timing_dma_frame_end_info.dropped = 16'(dropped);
    @(negedge clk);
    timing_dma_frame_end = 1'b0;
  endtask

  function automatic hrs_desc_t table_desc(input int k);
    hrs_desc_t desc;
    desc.base = 32'h2000_0000 + 32'h0010_0000 * k + 32'($urandom % 32'h1_0000);
    desc.channel_stride = 32'((1 << LOG2_NMAX) * 8 + 32 * ($urandom % 4));
    desc.chirp_stride = 64 + N_CHANNELS * desc.channel_stride;
    desc.chirp_count = 16'(2 + k);
    desc.irq_enable = 1'b1;
    return desc;
  endfunction

  // Nine frames start while the memory holds every write response. Frame 0
  // has a chirp whose writes wait, and frames 1 to 7 have their one chirp
  // dropped, so all eight await completion behind frame 0. The ninth frame
  // finds the table full and takes no descriptor. Once the responses flow,
  // the tenth frame takes the held descriptor, writes and completes.
  task automatic table_full_case();
    localparam int BASE = 100;
    hrs_desc_t descs[TABLE_FRAMES+1];
    hrs_completion_t want;
    bit taken;
    int cpl_before;

    while (cpl_expect.size() > 0 || outstanding > 0) @(negedge clk);
    for (int k = 0; k <= TABLE_FRAMES; k++) descs[k] = table_desc(k);
    stall_percent = 0;
    aw_stall_percent = 10;
    w_stall_percent = 10;
    b_block = 1'b1;
    cpl_before = cpl_seen;

    for (int k = 0; k < TABLE_FRAMES; k++) begin
      frame_start(BASE + k, 1'b1, descs[k], taken);
      if (!taken) fail($sformatf("frame %0d of %0d found the table full", k, TABLE_FRAMES));
      frame_errors[BASE+k] = 0;
      if (k == 0) begin
        fork
          send_chirp(BASE, 0, descs[0]);
        join_none
        repeat (200) @(negedge clk);
      end
      frame_end(BASE + k, 1, k == 0 ? 0 : 1);
      want.frame   = 32'(BASE + k);
      want.written = 16'(k == 0 ? 1 : 0);
      want.dropped = 16'(k == 0 ? 0 : 1);
      want.missing = descs[k].chirp_count - 16'd1;
      want.errors  = 0;
      cpl_expect.push_back(want);
    end
    repeat (50) @(negedge clk);
    if (cpl_seen != cpl_before) fail("completion while the memory held every response");

    // Ninth frame, no descriptor, so no chirps and no frame end from timing
    frame_start(BASE + TABLE_FRAMES, 1'b1, descs[TABLE_FRAMES], taken);
    if (taken) fail("ninth frame took a descriptor with eight frames awaiting completion");
    repeat (20) @(negedge clk);
    if (!dma_timing_frames_full) fail("table full flag fell with no completion");

    // Responses flow. The table has room from the cycle the first
    // completion record is pushed.
    b_block = 1'b0;
    while (!dma_regs_cpl_valid) begin
      if (!dma_timing_frames_full) fail("table full flag fell before a completion record");
      @(negedge clk);
    end
    frame_start(BASE + TABLE_FRAMES + 1, 1'b1, descs[TABLE_FRAMES], taken);
    if (!taken) fail("tenth frame took no descriptor after a completion");
    frame_errors[BASE+TABLE_FRAMES+1] = 0;
    send_chirp(BASE + TABLE_FRAMES + 1, 0, descs[TABLE_FRAMES]);
    frame_end(BASE + TABLE_FRAMES + 1, 1, 0);
    want.frame   = 32'(BASE + TABLE_FRAMES + 1);
    want.written = 16'd1;
    want.dropped = 16'd0;
    want.missing = descs[TABLE_FRAMES].chirp_count - 16'd1;
    want.errors  = 0;
    cpl_expect.push_back(want);
    while (cpl_expect.size() > 0 || outstanding > 0) @(negedge clk);
    if (cpl_seen != cpl_before + TABLE_FRAMES + 1)
      fail($sformatf("%0d completions after the full table, expected %0d", cpl_seen - cpl_before,
                     TABLE_FRAMES + 1));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    drive_idle();
    timing_desc_take          = 1'b0;
    timing_frame_number       = '0;
    regs_desc_head            = '0;
    timing_dma_frame_end      = 1'b0;
    timing_dma_frame_end_info = '0;
    m_axi_bvalid              = 1'b0;
    m_axi_bresp               = '0;
    m_axi_bid                 = '0;
    cbuf_be_slots             = '0;
    mit_dma_bursts            = '0;
    stall_percent             = 30;
    aw_stall_percent          = 30;
    w_stall_percent           = 30;
    for (int s = 0; s < N_SLOTS; s++) slot_busy[s] = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int f = 0; f < N_FRAMES; f++) begin
      hrs_desc_t desc;
      int chirps, skipped, frame_number;
      bit has_desc;
      frame_number = 2 * f + 1;
      has_desc = f != 2;
      stall_percent = (f % 2) ? 90 : 20;

      // One frame each with only the address or only the data channel stalled
      aw_stall_percent = f == 6 ? 0 : f == 5 ? 90 : stall_percent;
      w_stall_percent = f == 5 ? 0 : f == 6 ? 90 : stall_percent;
      chirps = 1 + $urandom % 4;
      skipped = $urandom % 2;
      desc.base = f == 3 ? 32'hFFFF_F000 - 32'(64 * ($urandom % 8)) + 32'($urandom % 64) :
          32'h0100_0000 * (f + 1) + $urandom % 32'h1_0000;
      desc.channel_stride = 32'((1 << LOG2_NMAX) * 8 + 32 * ($urandom % 4) + $urandom % 32);
      desc.chirp_stride = 64 + N_CHANNELS * desc.channel_stride + 32'($urandom % 4096);
      // Channel 2 of the second written chirp lands in the error range, so
      // the error record's chirp number is not zero
      if (f == 1) begin
        if (chirps < 2) chirps = 2;
        desc.base = ERR_LO - 32'(1 + skipped) * {desc.chirp_stride[31:6], 6'b0} -
            2 * {desc.channel_stride[31:5], 5'b0} - 64;
      end
      desc.chirp_count    = 16'(chirps + skipped + ($urandom % 2));
      desc.irq_enable     = 1'b1;

      // Frame pulse
      frame_start(frame_number, has_desc, desc, has_desc);

      if (has_desc) begin
        frame_errors[frame_number] = 0;
        for (int k = 0; k < chirps; k++) begin
          send_chirp(frame_number, k + (k > 0 ? skipped : 0), desc);
        end
      end

      // Frame end
      timing_dma_frame_end = 1'b1;
      timing_dma_frame_end_info.frame = 32'(frame_number);
      timing_dma_frame_end_info.opened = 16'(has_desc ? chirps + skipped : 0);
      timing_dma_frame_end_info.dropped = 16'(has_desc ? skipped : 0);
      if (has_desc) begin
        hrs_completion_t want;
        want.frame   = 32'(frame_number);
        want.written = 16'(chirps);
        want.dropped = 16'(skipped);
        want.missing = desc.chirp_count - 16'(chirps + skipped);
        want.errors  = 0;
        cpl_expect.push_back(want);
      end
      @(negedge clk);
      timing_dma_frame_end = 1'b0;
    end

    // Drain
    stall_percent    = 10;
    aw_stall_percent = 10;
    w_stall_percent  = 10;
    while (cpl_expect.size() > 0 || outstanding > 0 || dma_regs_err_valid) @(negedge clk);
    repeat (50) @(negedge clk);
    table_full_case();
    while (dma_regs_err_valid) @(negedge clk);
    repeat (50) @(negedge clk);

    // Memory image, beat by beat
    foreach (expect_mem[beat]) begin
      if (error_beat.exists(beat)) continue;
      if (!memory.exists(beat)) fail($sformatf("beat at %h never written", beat << 5));
      else if (memory[beat] !== expect_mem[beat])
        fail($sformatf("beat at %h is %h, expected %h", beat << 5, memory[beat], expect_mem[beat]));
    end
    foreach (memory[beat]) begin
      if (!expect_mem.exists(beat)) fail($sformatf("stray write at %h", beat << 5));
    end
    if (written_pulses != chirps_sent)
      fail($sformatf("%0d written pulses for %0d chirps", written_pulses, chirps_sent));
    if (bresp_pulses != error_bursts || err_records != error_bursts)
      fail($sformatf(
           "%0d error bursts, %0d counted, %0d logged", error_bursts, bresp_pulses, err_records));
    if (error_bursts == 0) fail("no burst hit the error range");
    if (stall_cycles == 0) fail("the back-end enable never fell");
    for (int s = 0; s < N_SLOTS; s++) if (slot_busy[s]) fail("slot never released");

    $display("chirps %0d, beats %0d, error bursts %0d, completions %0d, stalled cycles %0d",
             chirps_sent, expect_mem.size(), error_bursts, cpl_seen, stall_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
