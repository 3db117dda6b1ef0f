// ----------------------------------------------------------------------------
// hrs_regs_formal.sv : queue accesses of the register file over APB
// ----------------------------------------------------------------------------

module hrs_regs_formal
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 4,
    parameter int N_STREAMS = 1,
    parameter int N_LANES = 1,
    parameter int LOG2_NMAX = 10
) (
    input logic                                            clk,
    // APB4, free under the manager rules below
    input logic                                            apb_psel,
    input logic                                            apb_penable,
    input logic                                            apb_pwrite,
    input logic           [APB_ADDR_W-1:0]                 apb_paddr,
    input logic           [APB_DATA_W-1:0]                 apb_pwdata,
    input logic           [           3:0]                 apb_pstrb,
    input logic           [           2:0]                 apb_pprot,
    // Every other input is free
    input logic                                            seq_frame_pulse,
    input logic                                            timing_frame_start,
    input logic                                            timing_desc_take,
    input logic           [          31:0]                 timing_frame_number,
    input logic                                            dma_regs_cpl_valid,
    input hrs_completion_t                                 dma_regs_cpl,
    input logic                                            dma_regs_cpl_irq,
    input logic                                            timing_regs_err_valid,
    input hrs_err_rec_t                                    timing_regs_err,
    input logic           [  STREAM_W+2:0]                 timing_regs_err_lost,
    input logic                                            dma_regs_err_valid,
    input hrs_err_rec_t                                    dma_regs_err,
    input logic                                            est_regs_err_valid,
    input hrs_err_rec_t                                    est_regs_err,
    input hrs_count_evt_t                                  timing_regs_count,
    input hrs_count_evt_t                                  dma_regs_count,
    input logic                                            be_en,
    input logic                                            est_regs_fit_accept,
    input logic                                            est_regs_fit_reject,
    input logic                                            timing_regs_irq_dropped,
    input logic                                            timing_regs_irq_desc_empty,
    input logic                                            timing_regs_frame_full,
    input logic                                            dma_regs_irq_bresp,
    input logic                                            est_regs_irq_stale,
    input logic                                            timing_regs_chirp_open,
    input logic           [CBUF_ENTRY_W:0]                 cbuf_regs_entries_used,
    input logic           [           1:0]                 cbuf_regs_window_busy,
    input logic           [           1:0]                 cbuf_regs_basis_busy,
    input logic           [           1:0]                 est_regs_basis_busy,
    input logic           [           1:0]                 timing_regs_window_claim,
    input logic           [           1:0]                 timing_regs_basis_claim,
    input logic                                            cbuf_regs_be_busy,
    input logic           [   W_WCOEF-1:0]                 win_regs_rdata,
    input logic           [          17:0]                 est_regs_basis_rdata
);

  localparam logic [APB_ADDR_W-1:0] STATUS = 'h00C;
  localparam logic [APB_ADDR_W-1:0] BASIS_DATA = 'h07C;
  localparam logic [APB_ADDR_W-1:0] BASIS_LOADED = 'h0CC;
  localparam logic [APB_ADDR_W-1:0] DESC_BASE = 'h040;
  localparam logic [APB_ADDR_W-1:0] DESC_CSTRIDE = 'h044;
  localparam logic [APB_ADDR_W-1:0] DESC_HSTRIDE = 'h048;
  localparam logic [APB_ADDR_W-1:0] DESC_PUSH = 'h04C;
  localparam logic [APB_ADDR_W-1:0] CPL_POP = 'h05C;
  localparam logic [APB_ADDR_W-1:0] ERR_POP = 'h068;
  localparam logic [APB_ADDR_W-1:0] ERR_STATUS = 'h06C;

  logic                                            rst_n;
  logic            [APB_DATA_W-1:0]                apb_prdata;
  logic                                            apb_pready;
  logic                                            apb_pslverr;
  logic                                            irq;
  logic                                            regs_enable;
  hrs_timing_cfg_t                                 regs_timing_cfg;
  hrs_profile_t    [N_PROFILES-1:0]                regs_profiles;
  hrs_coef_t       [N_PROFILES-1:0]                regs_seeds;
  hrs_cond_cfg_t   [           1:0][N_COND_CFG-1:0] regs_cond_cfg;
  logic                                            regs_cond_parity;
  logic                                            regs_desc_empty;
  hrs_desc_t                                       regs_desc_head;
  logic                                            regs_timing_err_ready;
  logic                                            regs_dma_err_ready;
  logic                                            regs_est_err_ready;
  logic                                            regs_win_en;
  logic                                            regs_win_we;
  logic                                            regs_win_bank;
  logic            [ LOG2_NMAX-1:0]                regs_win_addr;
  logic            [   W_WCOEF-1:0]                regs_win_wdata;
  logic                                            regs_basis_en;
  logic                                            regs_basis_we;
  logic                                            regs_basis_matrix;
  logic                                            regs_basis_bank;
  logic            [ LOG2_NMAX+2:0]                regs_basis_addr;
  logic            [          17:0]                regs_basis_wdata;
  logic            [           1:0]                regs_est_basis_loaded;
  logic            [N_PROFILES-1:0]                regs_est_profile_reset;

  hrs_regs #(
      .N_CHANNELS(N_CHANNELS),
      .N_STREAMS (N_STREAMS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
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
      .timing_regs_err_lost      (timing_regs_err_lost),
      .dma_regs_err_valid        (dma_regs_err_valid),
      .dma_regs_err              (dma_regs_err),
      .regs_dma_err_ready        (regs_dma_err_ready),
      .est_regs_err_valid        (est_regs_err_valid),
      .est_regs_err              (est_regs_err),
      .regs_est_err_ready        (regs_est_err_ready),
      .timing_regs_count         (timing_regs_count),
      .dma_regs_count            (dma_regs_count),
      .be_en                     (be_en),
      .est_regs_fit_accept       (est_regs_fit_accept),
      .est_regs_fit_reject       (est_regs_fit_reject),
      .timing_regs_irq_dropped   (timing_regs_irq_dropped),
      .timing_regs_irq_desc_empty(timing_regs_irq_desc_empty),
      .timing_regs_frame_full    (timing_regs_frame_full),
      .dma_regs_irq_bresp        (dma_regs_irq_bresp),
      .est_regs_irq_stale        (est_regs_irq_stale),
      .timing_regs_chirp_open    (timing_regs_chirp_open),
      .cbuf_regs_entries_used    (cbuf_regs_entries_used),
      .cbuf_regs_window_busy     (cbuf_regs_window_busy),
      .cbuf_regs_basis_busy      (cbuf_regs_basis_busy),
      .est_regs_basis_busy       (est_regs_basis_busy),
      .timing_regs_window_claim  (timing_regs_window_claim),
      .timing_regs_basis_claim   (timing_regs_basis_claim),
      .cbuf_regs_be_busy         (cbuf_regs_be_busy),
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
      .regs_est_basis_loaded     (regs_est_basis_loaded),
      .regs_est_profile_reset    (regs_est_profile_reset)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ==========================================================================
  // Accesses
  // ==========================================================================

  logic       completed;
  logic       write;
  logic       write_ok;
  logic       read;
  logic       full_strobes;
  logic [2:0] desc_count;
  logic [2:0] cpl_count;
  logic [4:0] err_count;
  logic       err_overflow;

  assign completed    = apb_psel && apb_penable && apb_pready;
  assign write        = completed && apb_pwrite;
  assign write_ok     = write && !apb_pslverr;
  assign read         = completed && !apb_pwrite;
  assign full_strobes = apb_pstrb == 4'hF;

  // The queues as the log reports them; their own behaviour is proved in
  // the regs_log task
  assign desc_count   = dut.log.log_desc_count;
  assign cpl_count    = dut.log.log_cpl_count;
  assign err_count    = dut.log.log_err_count;
  assign err_overflow = dut.log.log_err_overflow;

  // APB4 manager: an access phase follows a setup phase or a wait state of
  // the same transfer, with address, direction, data and strobes held, and
  // a completed transfer is followed by a setup phase or idle.
  //
  // The rule holds in the reset cycle too, with no transfer before it.
  // Otherwise the first access phase could lack a setup phase, and the
  // write data copy taken there would be free.
  logic                  psel_q = 1'b0;
  logic                  completed_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic                  pwrite_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [           3:0] pstrb_q;

  always_ff @(posedge clk) begin
    psel_q      <= apb_psel;
    completed_q <= completed;
    paddr_q     <= apb_paddr;
    pwrite_q    <= apb_pwrite;
    pwdata_q    <= apb_pwdata;
    pstrb_q     <= apb_pstrb;
  end

  regs_apb_access_m :
  assume property (@(posedge clk) !apb_penable
                   || (apb_psel && psel_q && !completed_q && apb_paddr == paddr_q
                       && apb_pwrite == pwrite_q && apb_pwdata == pwdata_q
                       && apb_pstrb == pstrb_q));

  // Staged descriptor fields, from the writes that completed without error
  logic [31:0] base_q;
  logic [31:0] chirp_stride_q;
  logic [31:0] channel_stride_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q           <= '0;
      chirp_stride_q   <= '0;
      channel_stride_q <= '0;
    end else if (write_ok) begin
      if (apb_paddr == DESC_BASE) begin
        base_q <= apb_pwdata;
      end
      if (apb_paddr == DESC_CSTRIDE) begin
        chirp_stride_q <= apb_pwdata;
      end
      if (apb_paddr == DESC_HSTRIDE) begin
        channel_stride_q <= apb_pwdata;
      end
    end
  end

  // Records lost by the log or by chirp timing set the overflow flag and a
  // write of ERR_STATUS bit 8 clears it. A loss in the cycle of the clearing
  // write leaves it set.
  logic record_lost;
  logic record_lost_q;
  logic overflow_q;

  assign record_lost = dut.log.log_err_lost || timing_regs_err_lost != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_lost_q <= 1'b0;
      overflow_q    <= 1'b0;
    end else begin
      record_lost_q <= record_lost;
      if (record_lost) begin
        overflow_q <= 1'b1;
      end else if (write_ok && apb_paddr == ERR_STATUS && apb_pwdata[8]) begin
        overflow_q <= 1'b0;
      end
    end
  end

  // LOADED bits from the host writes that completed without error
  logic [1:0] loaded_q;
  logic [1:0] loaded_prev_q;
  logic [1:0] bank_busy;
  logic [1:0] bank_busy_q;

  assign bank_busy = cbuf_regs_basis_busy | est_regs_basis_busy | timing_regs_basis_claim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else if (write_ok && apb_paddr == BASIS_LOADED) begin
      loaded_q <= apb_pwdata[1:0];
    end else if (write_ok && apb_paddr == BASIS_DATA) begin
      loaded_q[dut.basis_bank_q] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    loaded_prev_q <= regs_est_basis_loaded;
    bank_busy_q   <= bank_busy;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A write's access phase uses the data copied in its setup phase
  regs_setup_data_a :
  assert property (@(posedge clk) !(rst_n && apb_psel && apb_penable && apb_pwrite)
                   || dut.setup_wdata_q == apb_pwdata);

  // A push of a fifth descriptor, unless a frame start takes one in the
  // same cycle, or of a COUNT of zero, is refused and pushes nothing; any
  // other push with full strobes is taken
  logic desc_taken;

  assign desc_taken = timing_desc_take && desc_count != '0;

  regs_desc_push_refused_a :
  assert property (@(posedge clk) !(rst_n && write && apb_paddr == DESC_PUSH
                                    && ((desc_count == 3'd4 && !desc_taken)
                                        || apb_pwdata[15:0] == '0))
                   || (apb_pslverr && !dut.log.log_desc_push));

  regs_desc_push_taken_a :
  assert property (@(posedge clk) !(rst_n && write && apb_paddr == DESC_PUSH && full_strobes
                                    && (desc_count != 3'd4 || desc_taken)
                                    && apb_pwdata[15:0] != '0)
                   || (!apb_pslverr && dut.log.log_desc_push));

  regs_desc_push_only_a :
  assert property (@(posedge clk) !(rst_n && dut.log.log_desc_push)
                   || (write_ok && apb_paddr == DESC_PUSH));

  // The pushed descriptor is the staged one with the written COUNT and IRQ
  regs_desc_staged_a :
  assert property (@(posedge clk) !rst_n
                   || (dut.desc_staged_q.base == base_q
                       && dut.desc_staged_q.chirp_stride == chirp_stride_q
                       && dut.desc_staged_q.channel_stride == channel_stride_q));

  regs_desc_push_data_a :
  assert property (@(posedge clk) !(rst_n && dut.log.log_desc_push)
                   || dut.log.log_desc_data == {base_q, chirp_stride_q, channel_stride_q,
                                                apb_pwdata[15:0], apb_pwdata[16]});

  // A pop of an empty completion queue or error log is refused and pops
  // nothing; a pop with full strobes of a queue that holds an entry is taken
  regs_cpl_pop_refused_a :
  assert property (@(posedge clk) !(rst_n && write && apb_paddr == CPL_POP && cpl_count == '0)
                   || (apb_pslverr && !dut.log.log_cpl_pop));

  regs_cpl_pop_taken_a :
  assert property (@(posedge clk) !(rst_n && write && apb_paddr == CPL_POP && full_strobes
                                    && cpl_count != '0)
                   || (!apb_pslverr && dut.log.log_cpl_pop));

  regs_cpl_pop_only_a :
  assert property (@(posedge clk) !(rst_n && dut.log.log_cpl_pop)
                   || (write_ok && apb_paddr == CPL_POP));

  regs_err_pop_refused_a :
  assert property (@(posedge clk) !(rst_n && write && apb_paddr == ERR_POP && err_count == '0)
                   || (apb_pslverr && !dut.log.log_err_pop));

  regs_err_pop_taken_a :
  assert property (@(posedge clk) !(rst_n && write && apb_paddr == ERR_POP && full_strobes
                                    && err_count != '0)
                   || (!apb_pslverr && dut.log.log_err_pop));

  regs_err_pop_only_a :
  assert property (@(posedge clk) !(rst_n && dut.log.log_err_pop)
                   || (write_ok && apb_paddr == ERR_POP));

  // The overflow flag is cleared only by a write of ERR_STATUS bit 8
  regs_ovf_clear_a :
  assert property (@(posedge clk) !rst_n
                   || dut.log.log_ovf_clear == (write_ok && apb_paddr == ERR_STATUS
                                                && apb_pwdata[8]));

  regs_ovf_flag_a :
  assert property (@(posedge clk) !rst_n || err_overflow == overflow_q);

  regs_ovf_irq_a :
  assert property (@(posedge clk) !(rst_n && record_lost_q) || dut.irq_status_q[IRQ_LOG_OVF]);

  // Queue state as the host reads it
  regs_status_queues_a :
  assert property (@(posedge clk) !(rst_n && read && apb_paddr == STATUS)
                   || (apb_prdata[8] == (desc_count == 3'd4)
                       && apb_prdata[9] == (desc_count == '0)
                       && apb_prdata[10] == (cpl_count != '0)
                       && apb_prdata[11] == (err_count != '0)
                       && apb_prdata[14:12] == cbuf_regs_entries_used
                       && apb_prdata[18:16] == desc_count
                       && apb_prdata[22:20] == cpl_count));

  regs_err_status_a :
  assert property (@(posedge clk) !(rst_n && read && apb_paddr == ERR_STATUS)
                   || apb_prdata == {23'h0, err_overflow, 3'h0, err_count});

  // LOADED follows the host writes, a change of a bank in use is refused,
  // and the bit of a bank in use never moves
  regs_loaded_a :
  assert property (@(posedge clk) !rst_n || regs_est_basis_loaded == loaded_q);

  regs_loaded_refused_a :
  assert property (@(posedge clk) !(rst_n && write && apb_paddr == BASIS_LOADED
                                    && ((apb_pwdata[1:0] ^ loaded_q) & bank_busy) != '0)
                   || apb_pslverr);

  regs_loaded_taken_a :
  assert property (@(posedge clk) !(rst_n && write && apb_paddr == BASIS_LOADED && full_strobes
                                    && ((apb_pwdata[1:0] ^ loaded_q) & bank_busy) == '0)
                   || !apb_pslverr);

  regs_loaded_still_a :
  assert property (@(posedge clk) !rst_n
                   || ((regs_est_basis_loaded ^ loaded_prev_q) & bank_busy_q) == '0);

  regs_loaded_read_a :
  assert property (@(posedge clk) !(rst_n && read && apb_paddr == BASIS_LOADED)
                   || apb_prdata == 32'(loaded_q));

  regs_loaded_status_a :
  assert property (@(posedge clk) !(rst_n && read && apb_paddr == STATUS)
                   || apb_prdata[3:2] == loaded_q);

  // ==========================================================================
  // Reachability
  // ==========================================================================

  regs_desc_full_refused_c :
  cover property (@(posedge clk) rst_n && write && apb_paddr == DESC_PUSH && desc_count == 3'd4);

  regs_loaded_kept_c :
  cover property (@(posedge clk) rst_n && write_ok && apb_paddr == BASIS_LOADED
                  && bank_busy != '0 && apb_pwdata[1:0] != loaded_q);

  regs_err_pop_taken_c :
  cover property (@(posedge clk) rst_n && dut.log.log_err_pop);

  regs_ovf_clear_lost_c :
  cover property (@(posedge clk) rst_n && dut.log.log_ovf_clear && timing_regs_err_lost != '0
                  && !dut.log.log_err_lost);

endmodule
