// ----------------------------------------------------------------------------
// hrs_top.sv : Harar-RSP range-processing block top level
// ----------------------------------------------------------------------------

module hrs_top
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_STREAMS  = 4,
    parameter int N_LANES    = 2,
    parameter int LOG2_NMAX  = 11
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Transceiver streams
    input  logic [   N_STREAMS-1:0]                  s_axis_tvalid,
    output logic [   N_STREAMS-1:0]                  s_axis_tready,
    input  logic [   N_STREAMS-1:0][AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [   N_STREAMS-1:0]                  s_axis_tlast,
    // Chirp sequencer
    input  logic                                     seq_frame_pulse,
    input  logic                                     seq_chirp_pulse,
    input  logic [   PROFILE_W-1:0]                  seq_profile,
    // Host registers
    input  logic                                     apb_psel,
    input  logic                                     apb_penable,
    input  logic                                     apb_pwrite,
    input  logic [  APB_ADDR_W-1:0]                  apb_paddr,
    input  logic [  APB_DATA_W-1:0]                  apb_pwdata,
    input  logic [APB_DATA_W/8-1:0]                  apb_pstrb,
    input  logic [             2:0]                  apb_pprot,
    output logic [  APB_DATA_W-1:0]                  apb_prdata,
    output logic                                     apb_pready,
    output logic                                     apb_pslverr,
    // Output memory
    output logic [    AXI_ID_W-1:0]                  m_axi_awid,
    output logic [  AXI_ADDR_W-1:0]                  m_axi_awaddr,
    output logic [             7:0]                  m_axi_awlen,
    output logic [             2:0]                  m_axi_awsize,
    output logic [             1:0]                  m_axi_awburst,
    output logic [             3:0]                  m_axi_awcache,
    output logic [             2:0]                  m_axi_awprot,
    output logic                                     m_axi_awvalid,
    input  logic                                     m_axi_awready,
    output logic [  AXI_DATA_W-1:0]                  m_axi_wdata,
    output logic [  AXI_STRB_W-1:0]                  m_axi_wstrb,
    output logic                                     m_axi_wlast,
    output logic                                     m_axi_wvalid,
    input  logic                                     m_axi_wready,
    input  logic [    AXI_ID_W-1:0]                  m_axi_bid,
    input  logic [             1:0]                  m_axi_bresp,
    input  logic                                     m_axi_bvalid,
    output logic                                     m_axi_bready,
    output logic                                     irq,
    // Frame processor
    output logic                                     frame_done_valid,
    output logic [            31:0]                  frame_done_number,
    output logic                                     active
);

  // ==========================================================================
  // Build checks
  // ==========================================================================

  localparam int CHANNELS_PER_STREAM = 4;

  if (N_CHANNELS != CHANNELS_PER_STREAM * N_STREAMS) begin : g_bad_channels
    $error("N_CHANNELS must be four times N_STREAMS");
  end
  if (N_CHANNELS % N_LANES != 0) begin : g_bad_lanes
    $error("N_CHANNELS must be a multiple of N_LANES");
  end
  if (LOG2_NMAX > MAX_LOG2N || LOG2_NMAX < MIN_LOG2N) begin : g_bad_size
    $error("LOG2_NMAX out of range");
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic core_rst_n;

  hrs_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (core_rst_n)
  );

  assign active = core_rst_n;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                                                       regs_enable;
  hrs_timing_cfg_t                                            regs_timing_cfg;
  hrs_profile_t     [  N_PROFILES-1:0]                        regs_profiles;
  hrs_coef_t        [  N_PROFILES-1:0]                        regs_seeds;
  hrs_cond_cfg_t    [             1:0][  N_COND_CFG-1:0]      regs_cond_cfg;
  logic                                                       regs_cond_parity;
  logic                                                       regs_desc_empty;
  hrs_desc_t                                                  regs_desc_head;
  logic                                                       regs_timing_err_ready;
  logic                                                       regs_dma_err_ready;
  logic                                                       regs_est_err_ready;
  logic                                                       regs_win_en;
  logic                                                       regs_win_we;
  logic                                                       regs_win_bank;
  logic             [   LOG2_NMAX-1:0]                        regs_win_addr;
  logic             [     W_WCOEF-1:0]                        regs_win_wdata;
  logic             [     W_WCOEF-1:0]                        win_regs_rdata;
  logic                                                       regs_basis_en;
  logic                                                       regs_basis_we;
  logic                                                       regs_basis_matrix;
  logic                                                       regs_basis_bank;
  logic             [   LOG2_NMAX+2:0]                        regs_basis_addr;
  logic             [            17:0]                        regs_basis_wdata;
  logic             [            17:0]                        est_regs_basis_rdata;
  logic             [             1:0]                        est_regs_basis_busy;
  logic             [  N_PROFILES-1:0]                        regs_est_profile_reset;
  logic             [             1:0]                        regs_est_basis_loaded;
  logic                                                       est_regs_err_valid;
  hrs_err_rec_t                                               est_regs_err;
  logic                                                       est_regs_fit_accept;
  logic                                                       est_regs_fit_reject;
  logic                                                       est_regs_irq_stale;
  logic             [    STREAM_W+2:0]                        timing_regs_err_lost;
  logic                                                       est_regs_err_lost;
  logic             [    STREAM_W+2:0]                        regs_err_lost;
  logic             [             2:0]                        cbuf_regs_entries_used;

  // Front end
  logic             [   N_STREAMS-1:0]                        ingest_timing_valid;
  logic             [   N_STREAMS-1:0]                        ingest_timing_last;
  logic             [   N_STREAMS-1:0]                        ingest_timing_wait;
  logic             [   N_STREAMS-1:0][  COND_LANES-1:0]      ingest_timing_clip;
  hrs_raw_sample_t  [   N_STREAMS-1:0][  COND_LANES-1:0]      ingest_cond_data;
  hrs_beat_tag_t    [   N_STREAMS-1:0]                        timing_cond_tag;
  logic                                                       timing_frame_start;
  logic                                                       timing_desc_take;
  logic                                                       dma_timing_frames_full;
  logic             [            31:0]                        timing_frame_number;
  logic                                                       timing_cbuf_open;
  logic             [CBUF_ENTRY_W-1:0]                        timing_cbuf_open_entry;
  hrs_chirp_rec_t                                             timing_cbuf_open_rec;
  hrs_coef_t                                                  timing_cbuf_open_coef;
  logic                                                       timing_cbuf_close;
  logic             [CBUF_ENTRY_W-1:0]                        timing_cbuf_close_entry;
  hrs_chirp_flags_t                                           timing_cbuf_close_flags;
  logic                                                       timing_est_open;
  logic                                                       timing_est_open_dropped;
  logic             [CBUF_ENTRY_W-1:0]                        timing_est_open_entry;
  hrs_chirp_rec_t                                             timing_est_open_rec;
  hrs_profile_t                                               timing_est_open_profile;
  hrs_coef_t                                                  timing_est_open_seed;
  logic                                                       timing_est_close;
  hrs_chirp_flags_t                                           timing_est_close_flags;
  logic                                                       timing_dma_frame_end;
  hrs_frame_end_t                                             timing_dma_frame_end_info;
  logic                                                       timing_regs_err_valid;
  hrs_err_rec_t                                               timing_regs_err;
  hrs_count_evt_t                                             timing_regs_count;
  logic                                                       timing_regs_irq_dropped;
  logic                                                       timing_regs_irq_desc_empty;
  logic                                                       timing_regs_frame_full;
  logic                                                       timing_regs_chirp_open;
  logic             [             1:0]                        timing_regs_window_claim;
  logic             [             1:0]                        timing_regs_basis_claim;
  logic                                                       cbuf_timing_free;
  logic             [CBUF_ENTRY_W-1:0]                        cbuf_timing_free_entry;
  logic                                                       cbuf_timing_overrun;
  logic             [   N_STREAMS-1:0]                        cond_cbuf_valid;
  hrs_cond_sample_t [   N_STREAMS-1:0][             3:0]      cond_cbuf_data;
  logic             [   N_STREAMS-1:0][             3:0]      cond_cbuf_clip;
  hrs_beat_tag_t    [   N_STREAMS-1:0]                        cond_cbuf_tag;
  logic             [   N_STREAMS-1:0]                        cond_ref_valid;
  hrs_cond_sample_t [   N_STREAMS-1:0]                        cond_ref_data;
  logic             [   N_STREAMS-1:0]                        cond_ref_clip;
  logic             [             1:0]                        cbuf_regs_window_busy;
  logic             [             1:0]                        cbuf_regs_basis_busy;
  logic                                                       cbuf_regs_be_busy;

  // Reference lane and estimator
  logic                                                       timing_ref_open;
  logic                                                       timing_ref_close;
  hrs_profile_t                                               timing_ref_profile;
  logic                                                       ref_est_valid;
  logic             [     INDEX_W-1:0]                        ref_est_index;
  logic signed      [            31:0]                        ref_est_residual;
  logic                                                       ref_est_implausible;
  logic                                                       ref_est_done;
  logic             [            15:0]                        ref_est_jumps;
  logic                                                       ref_est_early_valid;
  logic             [     INDEX_W-1:0]                        ref_est_early_index;
  logic                                                       ref_est_early_done;
  logic                                                       est_cbuf_fit_valid;
  logic             [CBUF_ENTRY_W-1:0]                        est_cbuf_fit_entry;
  hrs_fit_status_t                                            est_cbuf_fit;
  hrs_coef_t                                                  est_cbuf_coef;

  // Back end
  logic                                                       be_en;
  hrs_slot_t        [     N_SLOTS-1:0]                        cbuf_be_slots;
  logic             [     N_SLOTS-1:0]                        cbuf_be_slot_valid;
  logic                                                       cbuf_be_valid;
  hrs_cond_sample_t [     N_LANES-1:0]                        cbuf_be_data;
  logic             [     N_LANES-1:0]                        cbuf_be_clip;
  hrs_block_sb_t                                              cbuf_be_sb;
  hrs_cbuf_word_t   [     N_LANES-1:0]                        cbuf_mit_data;
  logic                                                       mit_comp1_valid;
  hrs_cbuf_word_t   [     N_LANES-1:0]                        mit_comp1_words;
  hrs_cond_sample_t [     N_LANES-1:0]                        mit_comp1_data;
  hrs_block_sb_t                                              mit_comp1_sb;
  logic             [     N_SLOTS-1:0][MAX_CHANNELS-1:0][7:0] mit_dma_bursts;
  logic                                                       comp1_ffta_valid;
  hrs_be_sample_t   [     N_LANES-1:0]                        comp1_ffta_data;
  hrs_block_sb_t                                              comp1_ffta_sb;
  logic                                                       ffta_dsk_valid;
  hrs_be_sample_t   [     N_LANES-1:0]                        ffta_dsk_data;
  hrs_block_sb_t                                              ffta_dsk_sb;
  logic                                                       ffta_empty;
  logic                                                       dsk_fftb_valid;
  hrs_be_sample_t   [     N_LANES-1:0]                        dsk_fftb_data;
  hrs_block_sb_t                                              dsk_fftb_sb;
  logic                                                       fftb_comp3_valid;
  hrs_be_sample_t   [     N_LANES-1:0]                        fftb_comp3_data;
  hrs_block_sb_t                                              fftb_comp3_sb;
  logic                                                       fftb_empty;
  logic                                                       comp3_win_valid;
  hrs_be_sample_t   [     N_LANES-1:0]                        comp3_win_data;
  hrs_block_sb_t                                              comp3_win_sb;
  logic                                                       win_fftc_valid;
  hrs_win_sample_t  [     N_LANES-1:0]                        win_fftc_data;
  hrs_block_sb_t                                              win_fftc_sb;
  logic                                                       fftc_bs_valid;
  hrs_out_sample_t  [     N_LANES-1:0]                        fftc_bs_data;
  hrs_block_sb_t                                              fftc_bs_sb;
  logic                                                       fftc_empty;
  logic                                                       bs_dma_valid;
  hrs_out_sample_t  [     N_LANES-1:0]                        bs_dma_data;
  hrs_block_sb_t                                              bs_dma_sb;
  logic             [     INDEX_W-1:0]                        bs_dma_bin;

  // Output DMA
  logic                                                       dma_be_en;
  logic                                                       dma_cbuf_release;
  logic             [      SLOT_W-1:0]                        dma_cbuf_release_slot;
  logic                                                       dma_regs_cpl_valid;
  hrs_completion_t                                            dma_regs_cpl;
  logic                                                       dma_regs_cpl_irq;
  logic                                                       dma_regs_err_valid;
  hrs_err_rec_t                                               dma_regs_err;
  hrs_count_evt_t                                             dma_regs_count;
  logic                                                       dma_regs_irq_bresp;

  // Slot table views
  hrs_coef_t        [     N_SLOTS-1:0]                        slot_coef;
  logic             [     N_SLOTS-1:0][    FIT_ID_W-1:0]      slot_fit_id;
  logic signed      [     N_SLOTS-1:0][      W_CURV-1:0]      slot_curvature;
  logic             [     N_SLOTS-1:0]                        slot_window_bank;
  logic signed      [     N_SLOTS-1:0][       W_EXP-1:0]      slot_exp_chirp;
  logic             [     N_SLOTS-1:0][     INDEX_W-1:0]      slot_bin_first;
  logic             [     N_SLOTS-1:0][    SAMPLE_W-1:0]      slot_bin_count;

  hrs_regs #(
      .N_CHANNELS(N_CHANNELS),
      .N_STREAMS (N_STREAMS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX)
  ) u_regs (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .apb_psel                  (apb_psel),
      .apb_penable               (apb_penable),
      .apb_pwrite                (apb_pwrite),
      .apb_paddr                 (apb_paddr),
      .apb_pwdata                (apb_pwdata),
      .apb_pstrb                 (apb_pstrb),
      .apb_pprot                 (apb_pprot),
      .apb_prdata                (apb_prdata),
      .apb_pready                (apb_pready),
      .apb_pslverr               (apb_pslverr),
      .irq                       (irq),
      .seq_frame_pulse           (seq_frame_pulse),
      .timing_frame_start        (timing_frame_start),
      .timing_desc_take          (timing_desc_take),
      .timing_frame_number       (timing_frame_number),
      .regs_enable               (regs_enable),
      .regs_timing_cfg           (regs_timing_cfg),
      .regs_profiles             (regs_profiles),
      .regs_seeds                (regs_seeds),
      .regs_cond_cfg             (regs_cond_cfg),
      .regs_cond_parity          (regs_cond_parity),
      .regs_desc_empty           (regs_desc_empty),
      .regs_desc_head            (regs_desc_head),
      .dma_regs_cpl_valid        (dma_regs_cpl_valid),
      .dma_regs_cpl              (dma_regs_cpl),
      .dma_regs_cpl_irq          (dma_regs_cpl_irq),
      .timing_regs_err_valid     (timing_regs_err_valid),
      .timing_regs_err           (timing_regs_err),
      .regs_timing_err_ready     (regs_timing_err_ready),
      .dma_regs_err_valid        (dma_regs_err_valid),
      .dma_regs_err              (dma_regs_err),
      .regs_dma_err_ready        (regs_dma_err_ready),
      .est_regs_err_valid        (est_regs_err_valid),
      .est_regs_err              (est_regs_err),
      .regs_est_err_ready        (regs_est_err_ready),
      .timing_regs_count         (timing_regs_count),
      .dma_regs_count            (dma_regs_count),
      .be_en                     (be_en),
      .timing_regs_irq_dropped   (timing_regs_irq_dropped),
      .timing_regs_irq_desc_empty(timing_regs_irq_desc_empty),
      .timing_regs_frame_full    (timing_regs_frame_full),
      .dma_regs_irq_bresp        (dma_regs_irq_bresp),
      .est_regs_irq_stale        (est_regs_irq_stale),
      .est_regs_fit_accept       (est_regs_fit_accept),
      .est_regs_fit_reject       (est_regs_fit_reject),
      .timing_regs_err_lost      (regs_err_lost),
      .regs_est_basis_loaded     (regs_est_basis_loaded),
      .regs_est_profile_reset    (regs_est_profile_reset),
      .timing_regs_chirp_open    (timing_regs_chirp_open),
      .cbuf_regs_window_busy     (cbuf_regs_window_busy),
      .cbuf_regs_basis_busy      (cbuf_regs_basis_busy),
      .cbuf_regs_be_busy         (cbuf_regs_be_busy),
      .cbuf_regs_entries_used    (cbuf_regs_entries_used),
      .regs_win_en               (regs_win_en),
      .regs_win_we               (regs_win_we),
      .regs_win_bank             (regs_win_bank),
      .regs_win_addr             (regs_win_addr),
      .regs_win_wdata            (regs_win_wdata),
      .win_regs_rdata            (win_regs_rdata),
      .regs_basis_en             (regs_basis_en),
      .regs_basis_we             (regs_basis_we),
      .regs_basis_matrix         (regs_basis_matrix),
      .regs_basis_bank           (regs_basis_bank),
      .regs_basis_addr           (regs_basis_addr),
      .regs_basis_wdata          (regs_basis_wdata),
      .est_regs_basis_rdata      (est_regs_basis_rdata),
      .est_regs_basis_busy       (est_regs_basis_busy),
      .timing_regs_window_claim  (timing_regs_window_claim),
      .timing_regs_basis_claim   (timing_regs_basis_claim)
  );

  // ==========================================================================
  // Ingest and conditioner, one per stream
  // ==========================================================================

  for (genvar x = 0; x < N_STREAMS; x++) begin : g_stream
    hrs_cond_cfg_t [1:0][COND_LANES-1:0] stream_cond_cfg;

    for (genvar p = 0; p < 2; p++) begin : g_parity
      for (genvar l = 0; l < CHANNELS_PER_STREAM; l++) begin : g_lane
        assign stream_cond_cfg[p][l] = regs_cond_cfg[p][CHANNELS_PER_STREAM*x+l];
      end
      assign stream_cond_cfg[p][REF_LANE] = regs_cond_cfg[p][COND_REF_CFG];
    end

    hrs_ingest #(
        .HAS_REF(x == 0)
    ) u_ingest (
        .clk                (clk),
        .rst_n              (core_rst_n),
        .s_axis_tvalid      (s_axis_tvalid[x]),
        .s_axis_tready      (s_axis_tready[x]),
        .s_axis_tdata       (s_axis_tdata[x]),
        .s_axis_tlast       (s_axis_tlast[x]),
        .cfg_clip_level     (regs_timing_cfg.clip_level),
        .ingest_timing_valid(ingest_timing_valid[x]),
        .ingest_timing_last (ingest_timing_last[x]),
        .ingest_cond_data   (ingest_cond_data[x]),
        .ingest_cond_clip   (ingest_timing_clip[x]),
        .ingest_regs_wait   (ingest_timing_wait[x])
    );

    hrs_condition #(
        .HAS_REF(x == 0)
    ) u_condition (
        .clk           (clk),
        .rst_n         (core_rst_n),
        .cond_in_valid (ingest_timing_valid[x]),
        .cond_in_data  (ingest_cond_data[x]),
        .cond_in_clip  (ingest_timing_clip[x]),
        .cond_in_tag   (timing_cond_tag[x]),
        .regs_cond_cfg (stream_cond_cfg),
        .cond_out_valid(cond_cbuf_valid[x]),
        .cond_out_data (cond_cbuf_data[x]),
        .cond_out_clip (cond_cbuf_clip[x]),
        .cond_out_tag  (cond_cbuf_tag[x]),
        .cond_ref_valid(cond_ref_valid[x]),
        .cond_ref_data (cond_ref_data[x]),
        .cond_ref_clip (cond_ref_clip[x])
    );

    // Only stream 0 carries the reference lane
    if (x != 0) begin : g_no_ref
      logic unused_ref;
      assign unused_ref = ^{cond_ref_valid[x], cond_ref_data[x], cond_ref_clip[x]};
    end
  end

  // ==========================================================================
  // Chirp timing and chirp buffer
  // ==========================================================================

  hrs_chirp_timing #(
      .N_STREAMS (N_STREAMS),
      .N_CHANNELS(N_CHANNELS),
      .LOG2_NMAX (LOG2_NMAX)
  ) u_chirp_timing (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .seq_frame_pulse           (seq_frame_pulse),
      .seq_chirp_pulse           (seq_chirp_pulse),
      .seq_profile               (seq_profile),
      .regs_timing_enable        (regs_enable),
      .regs_timing_cfg           (regs_timing_cfg),
      .regs_timing_profiles      (regs_profiles),
      .regs_timing_seeds         (regs_seeds),
      .regs_timing_parity        (regs_cond_parity),
      .regs_timing_desc_empty    (regs_desc_empty),
      .regs_timing_desc_count    (regs_desc_head.chirp_count),
      .dma_timing_frames_full    (dma_timing_frames_full),
      .ingest_timing_valid       (ingest_timing_valid),
      .ingest_timing_last        (ingest_timing_last),
      .ingest_timing_clip        (ingest_timing_clip),
      .ingest_timing_wait        (ingest_timing_wait),
      .timing_cond_tag           (timing_cond_tag),
      .timing_frame_start        (timing_frame_start),
      .timing_desc_take          (timing_desc_take),
      .timing_frame_number       (timing_frame_number),
      .cbuf_timing_free          (cbuf_timing_free),
      .cbuf_timing_free_entry    (cbuf_timing_free_entry),
      .timing_cbuf_open          (timing_cbuf_open),
      .timing_cbuf_open_entry    (timing_cbuf_open_entry),
      .timing_cbuf_open_rec      (timing_cbuf_open_rec),
      .timing_cbuf_open_coef     (timing_cbuf_open_coef),
      .timing_cbuf_close         (timing_cbuf_close),
      .timing_cbuf_close_entry   (timing_cbuf_close_entry),
      .timing_cbuf_close_flags   (timing_cbuf_close_flags),
      .cbuf_timing_overrun       (cbuf_timing_overrun),
      .timing_est_open           (timing_est_open),
      .timing_est_open_dropped   (timing_est_open_dropped),
      .timing_est_open_entry     (timing_est_open_entry),
      .timing_est_open_rec       (timing_est_open_rec),
      .timing_est_open_profile   (timing_est_open_profile),
      .timing_est_open_seed      (timing_est_open_seed),
      .timing_est_close          (timing_est_close),
      .timing_est_close_flags    (timing_est_close_flags),
      .timing_dma_frame_end      (timing_dma_frame_end),
      .timing_dma_frame_end_info (timing_dma_frame_end_info),
      .timing_regs_err_lost      (timing_regs_err_lost),
      .timing_regs_err_valid     (timing_regs_err_valid),
      .timing_regs_err           (timing_regs_err),
      .regs_timing_err_ready     (regs_timing_err_ready),
      .timing_regs_count         (timing_regs_count),
      .timing_regs_irq_dropped   (timing_regs_irq_dropped),
      .timing_regs_irq_desc_empty(timing_regs_irq_desc_empty),
      .timing_regs_frame_full    (timing_regs_frame_full),
      .timing_regs_chirp_open    (timing_regs_chirp_open),
      .timing_regs_window_claim  (timing_regs_window_claim),
      .timing_regs_basis_claim   (timing_regs_basis_claim)
  );

  hrs_chirp_buffer #(
      .N_CHANNELS   (N_CHANNELS),
      .N_STREAMS    (N_STREAMS),
      .N_LANES      (N_LANES),
      .LOG2_NMAX    (LOG2_NMAX),
      .HAS_ESTIMATOR(1'b1)
  ) u_chirp_buffer (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .cond_cbuf_valid        (cond_cbuf_valid),
      .cond_cbuf_data         (cond_cbuf_data),
      .cond_cbuf_clip         (cond_cbuf_clip),
      .cond_cbuf_tag          (cond_cbuf_tag),
      .timing_cbuf_tag        (timing_cond_tag),
      .timing_cbuf_open       (timing_cbuf_open),
      .timing_cbuf_open_entry (timing_cbuf_open_entry),
      .timing_cbuf_open_rec   (timing_cbuf_open_rec),
      .timing_cbuf_open_coef  (timing_cbuf_open_coef),
      .timing_cbuf_close      (timing_cbuf_close),
      .timing_cbuf_close_entry(timing_cbuf_close_entry),
      .timing_cbuf_close_flags(timing_cbuf_close_flags),
      .cbuf_timing_free       (cbuf_timing_free),
      .cbuf_timing_free_entry (cbuf_timing_free_entry),
      .cbuf_timing_overrun    (cbuf_timing_overrun),
      .est_cbuf_fit_valid     (est_cbuf_fit_valid),
      .est_cbuf_fit_entry     (est_cbuf_fit_entry),
      .est_cbuf_fit           (est_cbuf_fit),
      .est_cbuf_coef          (est_cbuf_coef),
      .be_en                  (be_en),
      .cbuf_be_valid          (cbuf_be_valid),
      .cbuf_be_data           (cbuf_be_data),
      .cbuf_be_clip           (cbuf_be_clip),
      .cbuf_be_sb             (cbuf_be_sb),
      .cbuf_be_slots          (cbuf_be_slots),
      .cbuf_be_slot_valid     (cbuf_be_slot_valid),
      .dma_cbuf_release       (dma_cbuf_release),
      .dma_cbuf_release_slot  (dma_cbuf_release_slot),
      .cbuf_regs_entries_used (cbuf_regs_entries_used),
      .cbuf_regs_window_busy  (cbuf_regs_window_busy),
      .cbuf_regs_basis_busy   (cbuf_regs_basis_busy),
      .cbuf_regs_be_busy      (cbuf_regs_be_busy)
  );

  // ==========================================================================
  // Reference extractor and estimator
  // ==========================================================================

  hrs_ref_delay u_ref_delay (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .timing_est_open      (timing_est_open),
      .timing_est_open_step (timing_est_open_profile.ref_step),
      .timing_est_open_plaus(timing_est_open_profile.plaus_limit),
      .timing_est_close     (timing_est_close),
      .timing_ref_open      (timing_ref_open),
      .timing_ref_close     (timing_ref_close),
      .timing_ref_profile   (timing_ref_profile)
  );

  hrs_ref_extract u_ref_extract (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .ref_in_valid       (cond_ref_valid[0]),
      .ref_in_sample      (cond_ref_data[0]),
      .ref_in_clip        (cond_ref_clip[0]),
      .ref_in_tag         (cond_cbuf_tag[0]),
      .ref_in_open        (timing_ref_open),
      .ref_in_close       (timing_ref_close),
      .ref_in_profile     (timing_ref_profile),
      .ref_out_valid      (ref_est_valid),
      .ref_out_index      (ref_est_index),
      .ref_out_residual   (ref_est_residual),
      .ref_out_implausible(ref_est_implausible),
      .ref_out_done       (ref_est_done),
      .ref_out_jumps      (ref_est_jumps),
      .ref_out_early_valid(ref_est_early_valid),
      .ref_out_early_index(ref_est_early_index),
      .ref_out_early_done (ref_est_early_done)
  );

  hrs_estimator #(
      .LOG2_NMAX(LOG2_NMAX)
  ) u_estimator (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .timing_est_open        (timing_est_open),
      .timing_est_open_dropped(timing_est_open_dropped),
      .timing_est_open_entry  (timing_est_open_entry),
      .timing_est_open_rec    (timing_est_open_rec),
      .timing_est_open_profile(timing_est_open_profile),
      .timing_est_open_seed   (timing_est_open_seed),
      .timing_est_close       (timing_est_close),
      .timing_est_close_flags (timing_est_close_flags),
      .ref_est_valid          (ref_est_valid),
      .ref_est_index          (ref_est_index),
      .ref_est_residual       (ref_est_residual),
      .ref_est_implausible    (ref_est_implausible),
      .ref_est_done           (ref_est_done),
      .ref_est_jumps          (ref_est_jumps),
      .ref_est_early_valid    (ref_est_early_valid),
      .ref_est_early_index    (ref_est_early_index),
      .ref_est_early_done     (ref_est_early_done),
      .regs_est_profile_reset (regs_est_profile_reset),
      .regs_est_basis_loaded  (regs_est_basis_loaded),
      .regs_basis_en          (regs_basis_en),
      .regs_basis_we          (regs_basis_we),
      .regs_basis_matrix      (regs_basis_matrix),
      .regs_basis_bank        (regs_basis_bank),
      .regs_basis_addr        (regs_basis_addr),
      .regs_basis_wdata       (regs_basis_wdata),
      .est_regs_basis_rdata   (est_regs_basis_rdata),
      .est_regs_basis_busy    (est_regs_basis_busy),
      .est_regs_err_valid     (est_regs_err_valid),
      .est_regs_err           (est_regs_err),
      .regs_est_err_ready     (regs_est_err_ready),
      .est_regs_err_lost      (est_regs_err_lost),
      .est_regs_fit_accept    (est_regs_fit_accept),
      .est_regs_fit_reject    (est_regs_fit_reject),
      .est_regs_irq_stale     (est_regs_irq_stale),
      .est_cbuf_fit_valid     (est_cbuf_fit_valid),
      .est_cbuf_fit_entry     (est_cbuf_fit_entry),
      .est_cbuf_fit           (est_cbuf_fit),
      .est_cbuf_coef          (est_cbuf_coef)
  );

  // Records lost in the estimator's queue set the log overflow as those lost
  // in chirp timing's queue do
  assign regs_err_lost = timing_regs_err_lost + (STREAM_W + 3)'(est_regs_err_lost);

  // ==========================================================================
  // Back-end enable
  // ==========================================================================

  // The DMA registers its enable, so no ready path runs through the units.
  assign be_en = dma_be_en;

  // ==========================================================================
  // Slot table views
  // ==========================================================================

  for (genvar s = 0; s < N_SLOTS; s++) begin : g_slot
    assign slot_coef[s]        = cbuf_be_slots[s].coef;
    assign slot_fit_id[s]      = cbuf_be_slots[s].fit.fit_id;
    assign slot_curvature[s]   = cbuf_be_slots[s].rec.curvature;
    assign slot_window_bank[s] = cbuf_be_slots[s].rec.window_bank;
    assign slot_exp_chirp[s]   = cbuf_be_slots[s].exp_chirp;
    assign slot_bin_first[s]   = cbuf_be_slots[s].rec.bin_first;
    assign slot_bin_count[s]   = cbuf_be_slots[s].rec.bin_count;
  end

  // ==========================================================================
  // Interference mitigation
  // ==========================================================================

  for (genvar l = 0; l < N_LANES; l++) begin : g_mit_lane
    assign cbuf_mit_data[l]  = '{clip: cbuf_be_clip[l], q: cbuf_be_data[l].q, i: cbuf_be_data[l].i};
    assign mit_comp1_data[l] = '{q: mit_comp1_words[l].q, i: mit_comp1_words[l].i};
  end

  hrs_mitigate #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) u_mitigate (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .be_en         (be_en),
      .mit_in_slots  (cbuf_be_slots),
      .mit_in_valid  (cbuf_be_valid),
      .mit_in_data   (cbuf_mit_data),
      .mit_in_sb     (cbuf_be_sb),
      .mit_out_valid (mit_comp1_valid),
      .mit_out_data  (mit_comp1_words),
      .mit_out_sb    (mit_comp1_sb),
      .mit_dma_bursts(mit_dma_bursts)
  );

  // ==========================================================================
  // Step 1, forward FFT, deskew, inverse FFT, step 3
  // ==========================================================================

  hrs_compensate #(
      .N_LANES  (N_LANES),
      .W_IN     (W_COND),
      .STEP3    (1'b0),
      .NORMALIZE(1'b1)
  ) u_step1 (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .be_en         (be_en),
      .slot_coef     (slot_coef),
      .slot_fit_id   (slot_fit_id),
      .comp_in_valid (mit_comp1_valid),
      .comp_in_data  (mit_comp1_data),
      .comp_in_sb    (mit_comp1_sb),
      .comp_out_valid(comp1_ffta_valid),
      .comp_out_data (comp1_ffta_data),
      .comp_out_sb   (comp1_ffta_sb)
  );

  hrs_fft #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX),
      .W_IN     (W_BE),
      .W_OUT    (W_BE),
      .INVERSE  (1'b0),
      .FIXED    (1'b0)
  ) u_fft_a (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .be_en        (be_en),
      .fft_in_valid (comp1_ffta_valid),
      .fft_in_data  (comp1_ffta_data),
      .fft_in_sb    (comp1_ffta_sb),
      .fft_out_valid(ffta_dsk_valid),
      .fft_out_data (ffta_dsk_data),
      .fft_out_sb   (ffta_dsk_sb),
      .fft_empty    (ffta_empty)
  );

  hrs_deskew #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_deskew (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .be_en         (be_en),
      .slot_curvature(slot_curvature),
      .dsk_in_valid  (ffta_dsk_valid),
      .dsk_in_data   (ffta_dsk_data),
      .dsk_in_sb     (ffta_dsk_sb),
      .dsk_out_valid (dsk_fftb_valid),
      .dsk_out_data  (dsk_fftb_data),
      .dsk_out_sb    (dsk_fftb_sb)
  );

  hrs_fft #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX),
      .W_IN     (W_BE),
      .W_OUT    (W_BE),
      .INVERSE  (1'b1),
      .FIXED    (1'b0)
  ) u_fft_b (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .be_en        (be_en),
      .fft_in_valid (dsk_fftb_valid),
      .fft_in_data  (dsk_fftb_data),
      .fft_in_sb    (dsk_fftb_sb),
      .fft_out_valid(fftb_comp3_valid),
      .fft_out_data (fftb_comp3_data),
      .fft_out_sb   (fftb_comp3_sb),
      .fft_empty    (fftb_empty)
  );

  hrs_compensate #(
      .N_LANES  (N_LANES),
      .W_IN     (W_BE),
      .STEP3    (1'b1),
      .NORMALIZE(1'b0)
  ) u_step3 (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .be_en         (be_en),
      .slot_coef     (slot_coef),
      .slot_fit_id   (slot_fit_id),
      .comp_in_valid (fftb_comp3_valid),
      .comp_in_data  (fftb_comp3_data),
      .comp_in_sb    (fftb_comp3_sb),
      .comp_out_valid(comp3_win_valid),
      .comp_out_data (comp3_win_data),
      .comp_out_sb   (comp3_win_sb)
  );

  // ==========================================================================
  // Window, range FFT, bin selection
  // ==========================================================================

  hrs_window #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_window (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .be_en           (be_en),
      .slot_window_bank(slot_window_bank),
      .slot_exp_chirp  (slot_exp_chirp),
      .win_in_valid    (comp3_win_valid),
      .win_in_data     (comp3_win_data),
      .win_in_sb       (comp3_win_sb),
      .win_out_valid   (win_fftc_valid),
      .win_out_data    (win_fftc_data),
      .win_out_sb      (win_fftc_sb),
      .win_host_en     (regs_win_en),
      .win_host_we     (regs_win_we),
      .win_host_bank   (regs_win_bank),
      .win_host_addr   (regs_win_addr),
      .win_host_wdata  (regs_win_wdata),
      .win_host_rdata  (win_regs_rdata),
      .win_bank_busy   (cbuf_regs_window_busy)
  );

  hrs_fft #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX),
      .W_IN     (W_WIN),
      .W_OUT    (W_OUT),
      .INVERSE  (1'b0),
      .FIXED    (1'b1)
  ) u_fft_c (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .be_en        (be_en),
      .fft_in_valid (win_fftc_valid),
      .fft_in_data  (win_fftc_data),
      .fft_in_sb    (win_fftc_sb),
      .fft_out_valid(fftc_bs_valid),
      .fft_out_data (fftc_bs_data),
      .fft_out_sb   (fftc_bs_sb),
      .fft_empty    (fftc_empty)
  );

  hrs_bin_select #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_bin_select (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .be_en         (be_en),
      .slot_bin_first(slot_bin_first),
      .slot_bin_count(slot_bin_count),
      .bs_in_valid   (fftc_bs_valid),
      .bs_in_data    (fftc_bs_data),
      .bs_in_sb      (fftc_bs_sb),
      .bs_out_valid  (bs_dma_valid),
      .bs_out_data   (bs_dma_data),
      .bs_out_sb     (bs_dma_sb),
      .bs_out_bin    (bs_dma_bin)
  );

  // ==========================================================================
  // Output DMA
  // ==========================================================================

  hrs_dma #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX)
  ) u_dma (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .be_en                    (be_en),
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
  // Frame completions
  // ==========================================================================

  // The strobe marks the cycle the completion meets its queue, kept or lost
  assign frame_done_valid  = dma_regs_cpl_valid;
  assign frame_done_number = dma_regs_cpl.frame;

  // ==========================================================================
  // Outputs without a reader
  // ==========================================================================

  // The clip bit leaves mitigation unchanged
  logic unused_ok;
  assign unused_ok = ^{mit_comp1_words, cbuf_be_slot_valid, ffta_empty, fftb_empty, fftc_empty};

endmodule
