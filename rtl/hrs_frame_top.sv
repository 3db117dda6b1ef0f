// ----------------------------------------------------------------------------
// hrs_frame_top.sv : frame processor top, reset and unit wiring
// ----------------------------------------------------------------------------

module hrs_frame_top
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Range processor
    input  logic                       range_done_valid,
    input  logic [               31:0] range_done_number,
    input  logic                       range_active,
    // APB4 subordinate
    input  logic                       apb_psel,
    input  logic                       apb_penable,
    input  logic                       apb_pwrite,
    input  logic [  FP_APB_ADDR_W-1:0] apb_paddr,
    input  logic [  FP_APB_DATA_W-1:0] apb_pwdata,
    input  logic [FP_APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [                2:0] apb_pprot,
    output logic [  FP_APB_DATA_W-1:0] apb_prdata,
    output logic                       apb_pready,
    output logic                       apb_pslverr,
    // AXI4 read manager
    output logic [    FP_AXI_ID_W-1:0] m_axi_arid,
    output logic [  FP_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [                7:0] m_axi_arlen,
    output logic [                2:0] m_axi_arsize,
    output logic [                1:0] m_axi_arburst,
    output logic [                3:0] m_axi_arcache,
    output logic [                2:0] m_axi_arprot,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    input  logic [    FP_AXI_ID_W-1:0] m_axi_rid,
    input  logic [  FP_AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [                1:0] m_axi_rresp,
    input  logic                       m_axi_rlast,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,
    // AXI4 write manager
    output logic [    FP_AXI_ID_W-1:0] m_axi_awid,
    output logic [  FP_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [                7:0] m_axi_awlen,
    output logic [                2:0] m_axi_awsize,
    output logic [                1:0] m_axi_awburst,
    output logic [                3:0] m_axi_awcache,
    output logic [                2:0] m_axi_awprot,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic [  FP_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [FP_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic [    FP_AXI_ID_W-1:0] m_axi_bid,
    input  logic [                1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    // Interrupt
    output logic                       irq
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic core_rst_n;

  hrs_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (core_rst_n)
  );

  // ==========================================================================
  // Boundary signals
  // ==========================================================================

  // Registers and job sequencer
  logic                                                   regs_job_valid;
  hrs_job_t                                               regs_job_head;
  logic                                                   job_regs_pop;
  logic                                                   regs_job_flush;
  logic                                                   job_regs_cpl_valid;
  hrs_job_cpl_t                                           job_regs_cpl;
  logic                                                   job_regs_irq_done;
  logic                                                   job_regs_err_valid;
  hrs_frame_err_rec_t                                     job_regs_err;
  hrs_frame_count_evt_t                                   job_regs_count;
  logic                 [              1:0]               job_regs_status;
  logic                 [             31:0]               job_regs_last_frame;
  logic                                                   job_regs_last_valid;
  logic                                                   job_regs_range_active_s2;
  logic                 [              1:0]               job_regs_win_claim;

  // Job sequencer and cube fetch
  hrs_job_run_t         [   JOB_COPIES-1:0]               job_run;
  logic                                                   job_fetch_hdr_valid;
  logic                                                   job_fetch_hdr_copy;
  logic                                                   fetch_job_hdr_ready;
  logic                                                   fetch_job_hdr_valid;
  logic                 [      CHIRP_W-1:0]               fetch_job_hdr_chirp;
  logic                 [    HDR_WORDS-1:0][        31:0] fetch_job_hdr_words;
  logic                                                   fetch_job_hdr_error;
  logic                                                   fetch_job_hdr_done;
  logic                                                   job_fetch_tile_valid;
  hrs_tile_t                                              job_fetch_tile;
  logic                                                   fetch_job_tile_ready;
  logic                                                   fetch_job_lookup_valid;
  logic                                                   fetch_job_lookup_copy;
  logic                 [      CHIRP_W-1:0]               fetch_job_lookup_chirp;
  logic                                                   job_fetch_lookup_used;
  logic signed          [      SHIFT_W-1:0]               job_fetch_lookup_shift;
  logic                                                   fetch_job_reads_done;
  logic                                                   fetch_job_read_error;
  logic                                                   fetch_job_read_error_copy;

  // Cube fetch and corner turn
  logic                 [              1:0]               turn_fetch_half_free;
  logic                                                   fetch_turn_beat_valid;
  hrs_tile_beat_t                                         fetch_turn_beat;
  logic                 [FP_AXI_DATA_W-1:0]               fetch_turn_beat_data;
  logic                                                   fetch_turn_tile_valid;
  logic                                                   fetch_turn_tile_half;
  hrs_tile_t                                              fetch_turn_tile;

  // Corner turn, Doppler FFT and cell buffer
  logic                                                   cell_dop_en;
  logic                 [              9:0]               turn_regs_win_addr;
  logic                 [     W_DWCOEF-1:0]               regs_turn_win_coef;
  logic                                                   turn_fft_valid;
  logic                 [      N_LANES-1:0][ 2*W_DIN-1:0] turn_fft_data;
  hrs_dop_sb_t                                            turn_fft_sb;
  logic                                                   fft_rotate_valid;
  logic                 [      N_LANES-1:0][2*W_DOUT-1:0] fft_rotate_data;
  hrs_dop_sb_t                                            fft_rotate_sb;
  logic                                                   rotate_cell_valid;
  logic                 [      N_LANES-1:0][2*W_DOUT-1:0] rotate_cell_data;
  hrs_dop_sb_t                                            rotate_cell_sb;
  logic                                                   turn_job_lookup_copy;
  logic                 [      CHIRP_W-1:0]               turn_job_lookup_chirp;
  logic                                                   job_turn_lookup_used;
  logic                                                   fft_empty;

  // Cell buffer and cube writer
  logic                                                   cell_write_valid;
  logic                 [FP_AXI_DATA_W-1:0]               cell_write_data;
  hrs_write_tag_t                                         cell_write_tag;
  logic                                                   write_cell_ready;
  logic                                                   write_job_done;
  logic                                                   write_job_done_copy;
  logic                                                   write_job_error;
  logic                                                   write_job_error_copy;

  // Error records
  logic                                                   fetch_regs_err_valid;
  hrs_frame_err_rec_t                                     fetch_regs_err;
  logic                                                   fetch_regs_rresp;
  logic                                                   write_regs_err_valid;
  hrs_frame_err_rec_t                                     write_regs_err;
  logic                                                   write_regs_bresp;

  // ==========================================================================
  // Registers
  // ==========================================================================

  hrs_frame_regs #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .regs_job_valid          (regs_job_valid),
      .regs_job_head           (regs_job_head),
      .job_regs_pop            (job_regs_pop),
      .regs_job_flush          (regs_job_flush),
      .job_regs_cpl_valid      (job_regs_cpl_valid),
      .job_regs_cpl            (job_regs_cpl),
      .job_regs_irq_done       (job_regs_irq_done),
      .job_regs_err_valid      (job_regs_err_valid),
      .job_regs_err            (job_regs_err),
      .job_regs_count          (job_regs_count),
      .job_regs_status         (job_regs_status),
      .job_regs_last_frame     (job_regs_last_frame),
      .job_regs_last_valid     (job_regs_last_valid),
      .job_regs_range_active_s2(job_regs_range_active_s2),
      .job_regs_win_claim      (job_regs_win_claim),
      .fetch_regs_err_valid    (fetch_regs_err_valid),
      .fetch_regs_err          (fetch_regs_err),
      .fetch_regs_rresp        (fetch_regs_rresp),
      .write_regs_err_valid    (write_regs_err_valid),
      .write_regs_err          (write_regs_err),
      .write_regs_bresp        (write_regs_bresp),
      .turn_regs_win_addr      (turn_regs_win_addr),
      .regs_turn_win_coef      (regs_turn_win_coef),
      .irq                     (irq)
  );

  // ==========================================================================
  // Job sequencer
  // ==========================================================================

  hrs_frame_job #(
      .N_CHANNELS(N_CHANNELS)
  ) u_job (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .range_done_valid         (range_done_valid),
      .range_done_number        (range_done_number),
      .range_active             (range_active),
      .regs_job_valid           (regs_job_valid),
      .regs_job_head            (regs_job_head),
      .job_regs_pop             (job_regs_pop),
      .regs_job_flush           (regs_job_flush),
      .job_regs_cpl_valid       (job_regs_cpl_valid),
      .job_regs_cpl             (job_regs_cpl),
      .job_regs_irq_done        (job_regs_irq_done),
      .job_regs_err_valid       (job_regs_err_valid),
      .job_regs_err             (job_regs_err),
      .job_regs_count           (job_regs_count),
      .job_regs_status          (job_regs_status),
      .job_regs_last_frame      (job_regs_last_frame),
      .job_regs_last_valid      (job_regs_last_valid),
      .job_regs_range_active_s2 (job_regs_range_active_s2),
      .job_regs_win_claim       (job_regs_win_claim),
      .job_run                  (job_run),
      .job_fetch_hdr_valid      (job_fetch_hdr_valid),
      .job_fetch_hdr_copy       (job_fetch_hdr_copy),
      .fetch_job_hdr_ready      (fetch_job_hdr_ready),
      .fetch_job_hdr_valid      (fetch_job_hdr_valid),
      .fetch_job_hdr_chirp      (fetch_job_hdr_chirp),
      .fetch_job_hdr_words      (fetch_job_hdr_words),
      .fetch_job_hdr_error      (fetch_job_hdr_error),
      .fetch_job_hdr_done       (fetch_job_hdr_done),
      .job_fetch_tile_valid     (job_fetch_tile_valid),
      .job_fetch_tile           (job_fetch_tile),
      .fetch_job_tile_ready     (fetch_job_tile_ready),
      .fetch_job_lookup_valid   (fetch_job_lookup_valid),
      .fetch_job_lookup_copy    (fetch_job_lookup_copy),
      .fetch_job_lookup_chirp   (fetch_job_lookup_chirp),
      .job_fetch_lookup_used    (job_fetch_lookup_used),
      .job_fetch_lookup_shift   (job_fetch_lookup_shift),
      .fetch_job_reads_done     (fetch_job_reads_done),
      .fetch_job_read_error     (fetch_job_read_error),
      .fetch_job_read_error_copy(fetch_job_read_error_copy),
      .turn_job_lookup_copy     (turn_job_lookup_copy),
      .turn_job_lookup_chirp    (turn_job_lookup_chirp),
      .job_turn_lookup_used     (job_turn_lookup_used),
      .write_job_done           (write_job_done),
      .write_job_done_copy      (write_job_done_copy),
      .write_job_error          (write_job_error),
      .write_job_error_copy     (write_job_error_copy)
  );

  // ==========================================================================
  // Cube fetch
  // ==========================================================================

  hrs_cube_fetch #(
      .N_CHANNELS(N_CHANNELS)
  ) u_fetch (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .job_run                  (job_run),
      .job_fetch_hdr_valid      (job_fetch_hdr_valid),
      .job_fetch_hdr_copy       (job_fetch_hdr_copy),
      .fetch_job_hdr_ready      (fetch_job_hdr_ready),
      .fetch_job_hdr_valid      (fetch_job_hdr_valid),
      .fetch_job_hdr_chirp      (fetch_job_hdr_chirp),
      .fetch_job_hdr_words      (fetch_job_hdr_words),
      .fetch_job_hdr_error      (fetch_job_hdr_error),
      .fetch_job_hdr_done       (fetch_job_hdr_done),
      .job_fetch_tile_valid     (job_fetch_tile_valid),
      .job_fetch_tile           (job_fetch_tile),
      .fetch_job_tile_ready     (fetch_job_tile_ready),
      .fetch_job_lookup_valid   (fetch_job_lookup_valid),
      .fetch_job_lookup_copy    (fetch_job_lookup_copy),
      .fetch_job_lookup_chirp   (fetch_job_lookup_chirp),
      .job_fetch_lookup_used    (job_fetch_lookup_used),
      .job_fetch_lookup_shift   (job_fetch_lookup_shift),
      .fetch_job_reads_done     (fetch_job_reads_done),
      .fetch_job_read_error     (fetch_job_read_error),
      .fetch_job_read_error_copy(fetch_job_read_error_copy),
      .turn_fetch_half_free     (turn_fetch_half_free),
      .fetch_turn_beat_valid    (fetch_turn_beat_valid),
      .fetch_turn_beat          (fetch_turn_beat),
      .fetch_turn_beat_data     (fetch_turn_beat_data),
      .fetch_turn_tile_valid    (fetch_turn_tile_valid),
      .fetch_turn_tile_half     (fetch_turn_tile_half),
      .fetch_turn_tile          (fetch_turn_tile),
      .fetch_regs_err_valid     (fetch_regs_err_valid),
      .fetch_regs_err           (fetch_regs_err),
      .fetch_regs_rresp         (fetch_regs_rresp),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready)
  );

  // ==========================================================================
  // Corner turn
  // ==========================================================================

  // The corner turn takes the copies as an unpacked array
  hrs_job_run_t turn_job_run[JOB_COPIES];

  for (genvar c = 0; c < JOB_COPIES; c++) begin : g_turn_run
    assign turn_job_run[c] = job_run[c];
  end

  hrs_corner_turn #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) u_turn (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .job_run              (turn_job_run),
      .turn_fetch_half_free (turn_fetch_half_free),
      .fetch_turn_beat_valid(fetch_turn_beat_valid),
      .fetch_turn_beat      (fetch_turn_beat),
      .fetch_turn_beat_data (fetch_turn_beat_data),
      .fetch_turn_tile_valid(fetch_turn_tile_valid),
      .fetch_turn_tile_half (fetch_turn_tile_half),
      .fetch_turn_tile      (fetch_turn_tile),
      .cell_dop_en          (cell_dop_en),
      .turn_regs_win_addr   (turn_regs_win_addr),
      .regs_turn_win_coef   (regs_turn_win_coef),
      .turn_fft_valid       (turn_fft_valid),
      .turn_fft_data        (turn_fft_data),
      .turn_fft_sb          (turn_fft_sb),
      .turn_job_lookup_copy (turn_job_lookup_copy),
      .turn_job_lookup_chirp(turn_job_lookup_chirp),
      .job_turn_lookup_used (job_turn_lookup_used)
  );

  // ==========================================================================
  // Doppler FFT
  // ==========================================================================

  hrs_fft #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NDMAX),
      .LOG2_NMIN(LOG2_NDMIN),
      .W_IN     (W_DIN),
      .W_OUT    (W_DOUT),
      .INVERSE  (1'b0),
      .FIXED    (1'b1),
      .SB_T     (hrs_dop_sb_t)
  ) u_doppler_fft (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .be_en        (cell_dop_en),
      .fft_in_valid (turn_fft_valid),
      .fft_in_data  (turn_fft_data),
      .fft_in_sb    (turn_fft_sb),
      .fft_out_valid(fft_rotate_valid),
      .fft_out_data (fft_rotate_data),
      .fft_out_sb   (fft_rotate_sb),
      .fft_empty    (fft_empty)
  );

  // ==========================================================================
  // TDM rotation
  // ==========================================================================

  localparam int TDM_ROTATE_LATENCY = 30;

  hrs_tdm_rotate #(
      .N_LANES(N_LANES),
      .LATENCY(TDM_ROTATE_LATENCY)
  ) u_tdm_rotate (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .job_run          (job_run),
      .cell_dop_en      (cell_dop_en),
      .fft_rotate_valid (fft_rotate_valid),
      .fft_rotate_data  (fft_rotate_data),
      .fft_rotate_sb    (fft_rotate_sb),
      .rotate_cell_valid(rotate_cell_valid),
      .rotate_cell_data (rotate_cell_data),
      .rotate_cell_sb   (rotate_cell_sb)
  );

  // ==========================================================================
  // Cell buffer
  // ==========================================================================

  hrs_cell_buffer #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) u_cell (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .job_run         (job_run),
      .cell_dop_en     (cell_dop_en),
      .fft_cell_valid  (rotate_cell_valid),
      .fft_cell_data   (rotate_cell_data),
      .fft_cell_sb     (rotate_cell_sb),
      .cell_write_valid(cell_write_valid),
      .cell_write_data (cell_write_data),
      .cell_write_tag  (cell_write_tag),
      .write_cell_ready(write_cell_ready)
  );

  // ==========================================================================
  // Cube writer
  // ==========================================================================

  hrs_cube_write u_write (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .job_run             (job_run),
      .cell_write_valid    (cell_write_valid),
      .cell_write_data     (cell_write_data),
      .cell_write_tag      (cell_write_tag),
      .write_cell_ready    (write_cell_ready),
      .write_job_done      (write_job_done),
      .write_job_done_copy (write_job_done_copy),
      .write_job_error     (write_job_error),
      .write_job_error_copy(write_job_error_copy),
      .write_regs_err_valid(write_regs_err_valid),
      .write_regs_err      (write_regs_err),
      .write_regs_bresp    (write_regs_bresp),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready)
  );

  // The engine's idle flag is used by no unit of this top
  logic unused_ok;
  assign unused_ok = fft_empty;

endmodule
