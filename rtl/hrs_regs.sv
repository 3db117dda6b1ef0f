// ----------------------------------------------------------------------------
// hrs_regs.sv : APB4 register file, counters and interrupts
// ----------------------------------------------------------------------------

module hrs_regs
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_STREAMS  = 4,
    parameter int N_LANES    = 2,
    parameter int LOG2_NMAX  = 11
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // APB4
    input  logic                                             apb_psel,
    input  logic                                             apb_penable,
    input  logic                                             apb_pwrite,
    input  logic            [APB_ADDR_W-1:0]                 apb_paddr,
    input  logic            [APB_DATA_W-1:0]                 apb_pwdata,
    input  logic            [           3:0]                 apb_pstrb,
    input  logic            [           2:0]                 apb_pprot,
    output logic            [APB_DATA_W-1:0]                 apb_prdata,
    output logic                                             apb_pready,
    output logic                                             apb_pslverr,
    output logic                                             irq,
    // Frame timing
    input  logic                                             seq_frame_pulse,
    input  logic                                             timing_frame_start,
    input  logic                                             timing_desc_take,
    input  logic            [          31:0]                 timing_frame_number,
    // Configuration
    output logic                                             regs_enable,
    output hrs_timing_cfg_t                                  regs_timing_cfg,
    output hrs_profile_t    [N_PROFILES-1:0]                 regs_profiles,
    output hrs_coef_t       [N_PROFILES-1:0]                 regs_seeds,
    output hrs_cond_cfg_t   [           1:0][N_COND_CFG-1:0] regs_cond_cfg,
    output logic                                             regs_cond_parity,
    // Descriptors and completions
    output logic                                             regs_desc_empty,
    output hrs_desc_t                                        regs_desc_head,
    input  logic                                             dma_regs_cpl_valid,
    input  hrs_completion_t                                  dma_regs_cpl,
    input  logic                                             dma_regs_cpl_irq,
    // Error records
    input  logic                                             timing_regs_err_valid,
    input  hrs_err_rec_t                                     timing_regs_err,
    output logic                                             regs_timing_err_ready,
    input  logic            [  STREAM_W+2:0]                 timing_regs_err_lost,
    input  logic                                             dma_regs_err_valid,
    input  hrs_err_rec_t                                     dma_regs_err,
    output logic                                             regs_dma_err_ready,
    input  logic                                             est_regs_err_valid,
    input  hrs_err_rec_t                                     est_regs_err,
    output logic                                             regs_est_err_ready,
    // Counter events
    input  hrs_count_evt_t                                   timing_regs_count,
    input  hrs_count_evt_t                                   dma_regs_count,
    input  logic                                             be_en,
    input  logic                                             est_regs_fit_accept,
    input  logic                                             est_regs_fit_reject,
    // Interrupt events
    input  logic                                             timing_regs_irq_dropped,
    input  logic                                             timing_regs_irq_desc_empty,
    input  logic                                             timing_regs_frame_full,
    input  logic                                             dma_regs_irq_bresp,
    input  logic                                             est_regs_irq_stale,
    // Status
    input  logic                                             timing_regs_chirp_open,
    input  logic            [CBUF_ENTRY_W:0]                 cbuf_regs_entries_used,
    input  logic            [           1:0]                 cbuf_regs_window_busy,
    input  logic            [           1:0]                 cbuf_regs_basis_busy,
    input  logic            [           1:0]                 est_regs_basis_busy,
    input  logic            [           1:0]                 timing_regs_window_claim,
    input  logic            [           1:0]                 timing_regs_basis_claim,
    input  logic                                             cbuf_regs_be_busy,
    // Window table host port
    output logic                                             regs_win_en,
    output logic                                             regs_win_we,
    output logic                                             regs_win_bank,
    output logic            [ LOG2_NMAX-1:0]                 regs_win_addr,
    output logic            [   W_WCOEF-1:0]                 regs_win_wdata,
    input  logic            [   W_WCOEF-1:0]                 win_regs_rdata,
    // Basis and matrix table host port
    output logic                                             regs_basis_en,
    output logic                                             regs_basis_we,
    output logic                                             regs_basis_matrix,
    output logic                                             regs_basis_bank,
    output logic            [ LOG2_NMAX+2:0]                 regs_basis_addr,
    output logic            [          17:0]                 regs_basis_wdata,
    input  logic            [          17:0]                 est_regs_basis_rdata,
    // Estimator control
    output logic            [           1:0]                 regs_est_basis_loaded,
    output logic            [N_PROFILES-1:0]                 regs_est_profile_reset
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] ID = 'h000;
  localparam logic [APB_ADDR_W-1:0] BUILD = 'h004;
  localparam logic [APB_ADDR_W-1:0] CTRL = 'h008;
  localparam logic [APB_ADDR_W-1:0] STATUS = 'h00C;
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS = 'h010;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE = 'h014;
  localparam logic [APB_ADDR_W-1:0] FRAME_NUMBER = 'h018;
  localparam logic [APB_ADDR_W-1:0] DESC_BASE = 'h040;
  localparam logic [APB_ADDR_W-1:0] DESC_CSTRIDE = 'h044;
  localparam logic [APB_ADDR_W-1:0] DESC_HSTRIDE = 'h048;
  localparam logic [APB_ADDR_W-1:0] DESC_PUSH = 'h04C;
  localparam logic [APB_ADDR_W-1:0] CPL_FRAME = 'h050;
  localparam logic [APB_ADDR_W-1:0] CPL_COUNTS = 'h054;
  localparam logic [APB_ADDR_W-1:0] CPL_ERRORS = 'h058;
  localparam logic [APB_ADDR_W-1:0] CPL_POP = 'h05C;
  localparam logic [APB_ADDR_W-1:0] ERR_HEAD = 'h060;
  localparam logic [APB_ADDR_W-1:0] ERR_DETAIL = 'h064;
  localparam logic [APB_ADDR_W-1:0] ERR_POP = 'h068;
  localparam logic [APB_ADDR_W-1:0] ERR_STATUS = 'h06C;
  localparam logic [APB_ADDR_W-1:0] WIN_ADDR = 'h070;
  localparam logic [APB_ADDR_W-1:0] WIN_DATA = 'h074;
  localparam logic [APB_ADDR_W-1:0] BASIS_ADDR = 'h078;
  localparam logic [APB_ADDR_W-1:0] BASIS_DATA = 'h07C;
  localparam logic [APB_ADDR_W-1:0] CNT_FIRST = 'h080;
  localparam logic [APB_ADDR_W-1:0] CNT_CLEAR = 'h0BC;
  localparam logic [APB_ADDR_W-1:0] CNT_LAST = 'h0C4;
  localparam logic [APB_ADDR_W-1:0] BASIS_LOADED = 'h0CC;
  localparam logic [APB_ADDR_W-1:0] CNT_LOG_LOST_ADDR = 'h0D0;
  localparam logic [APB_ADDR_W-1:0] CNT_FRAME_FULL_ADDR = 'h0D4;

  localparam logic [31:0] ID_VALUE = 32'h4852_5350;
  localparam logic [31:0] BUILD_VALUE = {
    12'h000, 4'(LOG2_NMAX), 2'b00, 2'(N_LANES), 1'b0, 3'(N_STREAMS), 3'b000, 5'(N_CHANNELS)
  };

  // Counter order follows the map from 0x080, CNT_CLEAR left out
  typedef enum int unsigned {
    CNT_CHIRPS     = 0,
    CNT_WRITTEN    = 1,
    CNT_DROPPED    = 2,
    CNT_STRAY      = 3,
    CNT_LONG       = 4,
    CNT_SHORT      = 5,
    CNT_MISALIGNED = 6,
    CNT_LATE       = 7,
    CNT_CLIP       = 8,
    CNT_INPUT_WAIT = 9,
    CNT_BRESP      = 10,
    CNT_FIT_REJECT = 11,
    CNT_TIMEOUT    = 12,
    CNT_STALL      = 13,
    CNT_CPL_LOST   = 14,
    CNT_FIT_ACCEPT = 15,
    CNT_STALE      = 16,
    CNT_LOG_LOST   = 17,
    CNT_FRAME_FULL = 18
  } counter_e;

  localparam int N_COUNTERS = 19;

  // ==========================================================================
  // Access phase
  // ==========================================================================

  logic                  access;
  logic                  out_of_reset_q;
  logic                  win_wait_q;
  logic                  win_read_start;
  logic                  basis_wait_q;
  logic                  basis_read_start;
  logic                  commit;
  logic                  write_commit;
  logic                  refuse;
  logic                  mapped;
  logic                  read_only;
  logic [APB_DATA_W-1:0] read_data;
  logic [APB_ADDR_W-1:0] addr;
  logic                  counter_sel;
  logic [           4:0] counter_word;
  logic [           4:0] counter_index;

  assign access = apb_psel && apb_penable;
  assign addr = apb_paddr;
  assign counter_sel = (addr >= CNT_FIRST && addr <= CNT_LAST && addr != CNT_CLEAR &&
      addr[1:0] == 2'b00) || addr == CNT_LOG_LOST_ADDR || addr == CNT_FRAME_FULL_ADDR;
  assign counter_word = addr[6:2];
  assign counter_index = addr == CNT_LOG_LOST_ADDR ? 5'(CNT_LOG_LOST)
                       : addr == CNT_FRAME_FULL_ADDR ? 5'(CNT_FRAME_FULL)
                       : addr > CNT_CLEAR ? counter_word - 5'd1 : counter_word;

  // Held low through reset, so an access started then waits it out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Write data
  // ==========================================================================

  // APB holds the write data from the setup phase to the end of the access,
  // so the access phase reads a copy taken in the setup phase. This keeps the
  // late data input off the write enables and the refusal of DESC_PUSH.
  logic [APB_DATA_W-1:0] setup_wdata_q;

  always_ff @(posedge clk) begin
    if (apb_psel && !apb_penable) begin
      setup_wdata_q <= apb_pwdata;
    end
  end

  // ==========================================================================
  // Window table port
  // ==========================================================================

  logic [LOG2_NMAX-1:0] win_index_q;
  logic                 win_bank_q;
  logic                 win_data_sel;
  logic [          1:0] win_busy;
  logic                 win_bank_busy;
  logic                 win_advance;

  // A bank is in use from the cycle after the chirp pulse that names it
  assign win_data_sel = addr == WIN_DATA;
  assign win_busy = cbuf_regs_window_busy | timing_regs_window_claim;
  assign win_bank_busy = win_busy[win_bank_q];

  // A read of a busy bank is refused like a write, because the table RAM has
  // one port and the window unit reads that bank.
  assign win_read_start = access && out_of_reset_q && win_data_sel && !apb_pwrite &&
      !win_bank_busy && !win_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wait_q <= 1'b0;
    end else begin
      win_wait_q <= win_read_start;
    end
  end

  assign apb_pready = out_of_reset_q && !win_read_start && !basis_read_start;
  assign commit = access && apb_pready;
  assign write_commit = commit && apb_pwrite && !refuse;
  assign win_advance = commit && win_data_sel && !refuse;

  // A table write takes a decode of its own, as the queue pops below do. At
  // WIN_DATA only the strobes and a busy bank refuse a write, so it equals
  // write_commit there in every transfer with a setup phase, and the late
  // refusals of other addresses stay off the enables of the table macros.
  logic win_write;

  assign win_write = access && out_of_reset_q && apb_pwrite && apb_pstrb == 4'hF &&
      win_data_sel && !win_bank_busy;

  assign regs_win_en = win_read_start || win_write;
  assign regs_win_we = apb_pwrite;
  assign regs_win_bank = win_bank_q;
  assign regs_win_addr = win_index_q;
  assign regs_win_wdata = apb_pwdata[W_WCOEF-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_index_q <= '0;
      win_bank_q  <= 1'b0;
    end else if (write_commit && addr == WIN_ADDR) begin
      win_index_q <= setup_wdata_q[LOG2_NMAX-1:0];
      win_bank_q  <= setup_wdata_q[12];
    end else if (win_advance) begin
      win_index_q <= win_index_q + LOG2_NMAX'(1);
    end
  end

  // ==========================================================================
  // Basis and matrix table port
  // ==========================================================================

  localparam int BASIS_INDEX_W = LOG2_NMAX + 3;
  localparam int MATRIX_WORDS = 72;

  logic [BASIS_INDEX_W-1:0] basis_index_q;
  logic                     basis_bank_q;
  logic                     basis_matrix_q;
  logic                     basis_data_sel;
  logic [              1:0] basis_busy;
  logic                     basis_blocked;
  logic                     basis_advance;

  // Chirp timing, the chirp buffer or the estimator may hold a bank
  assign basis_data_sel = addr == BASIS_DATA;
  assign basis_busy = cbuf_regs_basis_busy | est_regs_basis_busy | timing_regs_basis_claim;
  assign basis_blocked = basis_busy[basis_bank_q] ||
      (basis_matrix_q && basis_index_q >= BASIS_INDEX_W'(MATRIX_WORDS));

  assign basis_read_start = access && out_of_reset_q && basis_data_sel && !apb_pwrite &&
      !basis_blocked && !basis_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basis_wait_q <= 1'b0;
    end else begin
      basis_wait_q <= basis_read_start;
    end
  end

  assign basis_advance = commit && basis_data_sel && !refuse;

  // A read takes the short read decode alone, so that the table read enables
  // do not wait for the write refusals
  assign regs_basis_en = apb_pwrite ? write_commit && basis_data_sel : basis_read_start;
  assign regs_basis_we = apb_pwrite;
  assign regs_basis_matrix = basis_matrix_q;
  assign regs_basis_bank = basis_bank_q;
  assign regs_basis_addr = basis_index_q;
  assign regs_basis_wdata = apb_pwdata[17:0];

  // The index wraps within its field
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basis_index_q  <= '0;
      basis_bank_q   <= 1'b0;
      basis_matrix_q <= 1'b0;
    end else if (write_commit && addr == BASIS_ADDR) begin
      basis_index_q  <= setup_wdata_q[BASIS_INDEX_W-1:0];
      basis_bank_q   <= setup_wdata_q[16];
      basis_matrix_q <= setup_wdata_q[20];
    end else if (basis_advance) begin
      basis_index_q <= basis_index_q + BASIS_INDEX_W'(1);
    end
  end

  // ==========================================================================
  // Basis banks loaded
  // ==========================================================================

  // Setting or clearing LOADED counts as a table write, so a BASIS_LOADED
  // write that changes the bit of a bank in use is refused. Rewriting the
  // bit a busy bank already has is carried out, so that the host can load
  // one bank while chirps use the other.
  logic [1:0] basis_loaded_q;
  logic [1:0] loaded_change;
  logic       loaded_blocked;
  logic       loaded_write;
  logic       basis_data_write;

  assign loaded_change    = (setup_wdata_q[1:0] ^ basis_loaded_q) & basis_busy;
  assign loaded_blocked   = addr == BASIS_LOADED && loaded_change != '0;
  assign loaded_write     = write_commit && addr == BASIS_LOADED;
  assign basis_data_write = write_commit && basis_data_sel;

  for (genvar bank = 0; bank < 2; bank++) begin : g_loaded
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        basis_loaded_q[bank] <= 1'b0;
      end else if (loaded_write) begin
        basis_loaded_q[bank] <= setup_wdata_q[bank];
      end else if (basis_data_write && basis_bank_q == bank[0]) begin
        basis_loaded_q[bank] <= 1'b0;
      end
    end
  end

  assign regs_est_basis_loaded = basis_loaded_q;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================

  logic                  cfg_hit;
  logic                  cfg_refuse;
  logic [APB_DATA_W-1:0] cfg_rdata;

  // Chirp timing copies the shadows one cycle after the frame pulse reaches
  // the ports. A shadow write that completes in the pulse cycle is held for
  // one cycle, so that the copy still takes the old value and the write
  // reaches the active set at the following pulse, as the datasheet says.
  // The next access cannot complete before the held write has landed.
  logic                  cfg_defer_q;
  logic [APB_ADDR_W-1:0] cfg_defer_addr_q;
  logic [APB_DATA_W-1:0] cfg_defer_data_q;
  logic                  cfg_write;
  logic [APB_ADDR_W-1:0] cfg_addr;
  logic [APB_DATA_W-1:0] cfg_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_defer_q <= 1'b0;
    end else begin
      cfg_defer_q <= write_commit && cfg_hit && seq_frame_pulse;
    end
  end

  always_ff @(posedge clk) begin
    if (write_commit && seq_frame_pulse) begin
      cfg_defer_addr_q <= addr;
      cfg_defer_data_q <= setup_wdata_q;
    end
  end

  assign cfg_write = (write_commit && !seq_frame_pulse) || cfg_defer_q;
  assign cfg_addr  = cfg_defer_q ? cfg_defer_addr_q : addr;
  assign cfg_wdata = cfg_defer_q ? cfg_defer_data_q : setup_wdata_q;

  hrs_regs_cfg #(
      .N_CHANNELS(N_CHANNELS),
      .LOG2_NMAX (LOG2_NMAX)
  ) cfg (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_write         (cfg_write),
      .cfg_addr          (cfg_addr),
      .cfg_wdata         (cfg_wdata),
      .cfg_hit           (cfg_hit),
      .cfg_refuse        (cfg_refuse),
      .cfg_rdata         (cfg_rdata),
      .timing_frame_start(timing_frame_start),
      .regs_timing_cfg   (regs_timing_cfg),
      .regs_profiles     (regs_profiles),
      .regs_seeds        (regs_seeds),
      .regs_cond_cfg     (regs_cond_cfg),
      .regs_cond_parity  (regs_cond_parity)
  );

  // ==========================================================================
  // Queues and error log
  // ==========================================================================

  hrs_desc_t             desc_staged_q;
  hrs_desc_t             desc_push_data;
  logic                  desc_full;
  logic                  desc_taken;
  logic            [2:0] desc_count;
  hrs_completion_t       cpl_head;
  logic                  cpl_empty;
  logic            [2:0] cpl_count;
  logic                  cpl_lost;
  hrs_err_rec_t          err_head;
  logic                  err_empty;
  logic            [4:0] err_count;
  logic                  err_overflow;
  logic                  err_written;
  logic                  err_lost;
  logic                  err_lost_any;

  // A frame start that takes a descriptor from a full queue makes room for
  // a push in the same cycle
  assign desc_taken = timing_desc_take && !regs_desc_empty;

  // The pops take a decode of their own, without the refusals of other
  // addresses, because their select drives every word of the log. At their
  // addresses only the strobes and an empty queue refuse them, so each
  // equals write_commit at its address in every transfer with a setup phase.
  logic pop_write;
  logic cpl_pop;
  logic err_pop;

  assign pop_write = access && out_of_reset_q && apb_pwrite && apb_pstrb == 4'hF;
  assign cpl_pop   = pop_write && addr == CPL_POP && !cpl_empty;
  assign err_pop   = pop_write && addr == ERR_POP && !err_empty;

  // The descriptor push takes the same kind of decode, because its enable
  // drives every word of the descriptor queue. At DESC_PUSH only the strobes,
  // a full queue that no frame start empties and a COUNT of zero refuse it.
  logic desc_push;

  assign desc_push = pop_write && addr == DESC_PUSH && !(desc_full && !desc_taken) &&
      setup_wdata_q[15:0] != '0;

  always_comb begin
    desc_push_data             = desc_staged_q;
    desc_push_data.chirp_count = setup_wdata_q[15:0];
    desc_push_data.irq_enable  = setup_wdata_q[16];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_staged_q <= '0;
    end else if (write_commit) begin
      if (addr == DESC_BASE) begin
        desc_staged_q.base <= setup_wdata_q;
      end
      if (addr == DESC_CSTRIDE) begin
        desc_staged_q.chirp_stride <= setup_wdata_q;
      end
      if (addr == DESC_HSTRIDE) begin
        desc_staged_q.channel_stride <= setup_wdata_q;
      end
    end
  end

  hrs_regs_log log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .log_desc_push        (desc_push),
      .log_desc_data        (desc_push_data),
      .timing_desc_take     (timing_desc_take),
      .regs_desc_empty      (regs_desc_empty),
      .regs_desc_head       (regs_desc_head),
      .log_desc_full        (desc_full),
      .log_desc_count       (desc_count),
      .dma_regs_cpl_valid   (dma_regs_cpl_valid),
      .dma_regs_cpl         (dma_regs_cpl),
      .log_cpl_pop          (cpl_pop),
      .log_cpl_head         (cpl_head),
      .log_cpl_empty        (cpl_empty),
      .log_cpl_count        (cpl_count),
      .log_cpl_lost         (cpl_lost),
      .timing_regs_err_valid(timing_regs_err_valid),
      .timing_regs_err      (timing_regs_err),
      .regs_timing_err_ready(regs_timing_err_ready),
      .timing_regs_err_lost (timing_regs_err_lost != '0),
      .dma_regs_err_valid   (dma_regs_err_valid),
      .dma_regs_err         (dma_regs_err),
      .regs_dma_err_ready   (regs_dma_err_ready),
      .est_regs_err_valid   (est_regs_err_valid),
      .est_regs_err         (est_regs_err),
      .regs_est_err_ready   (regs_est_err_ready),
      .log_err_pop          (err_pop),
      .log_ovf_clear        (write_commit && addr == ERR_STATUS && setup_wdata_q[8]),
      .log_err_head         (err_head),
      .log_err_empty        (err_empty),
      .log_err_count        (err_count),
      .log_err_overflow     (err_overflow),
      .log_err_written      (err_written),
      .log_err_lost         (err_lost)
  );

  // ==========================================================================
  // Control and interrupts
  // ==========================================================================

  logic [N_IRQ-1:0] irq_status_q;
  logic [N_IRQ-1:0] irq_enable_q;
  logic [N_IRQ-1:0] irq_event;
  logic [N_IRQ-1:0] irq_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_enable <= 1'b0;
    end else if (write_commit && addr == CTRL) begin
      regs_enable <= setup_wdata_q[0];
    end
  end

  // RESET_FIT bits pulse for one cycle and read zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_est_profile_reset <= '0;
    end else begin
      regs_est_profile_reset <= write_commit && addr == CTRL ? setup_wdata_q[8+:N_PROFILES] : '0;
    end
  end

  // Records lost in the log or in chirp timing's queue
  assign err_lost_any = err_lost || timing_regs_err_lost != '0;

  always_comb begin
    irq_event                 = '0;
    irq_event[IRQ_FRAME_DONE] = dma_regs_cpl_valid && dma_regs_cpl_irq;
    irq_event[IRQ_ERROR]      = err_written;
    irq_event[IRQ_LOG_OVF]    = err_lost_any;
    irq_event[IRQ_BRESP]      = dma_regs_irq_bresp;
    irq_event[IRQ_STALE]      = est_regs_irq_stale;
    irq_event[IRQ_DROPPED]    = timing_regs_irq_dropped;
    irq_event[IRQ_DESC_EMPTY] = timing_regs_irq_desc_empty;
  end

  assign irq_clear = write_commit && addr == IRQ_STATUS ? setup_wdata_q[N_IRQ-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (|irq_event || |irq_clear) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_commit && addr == IRQ_ENABLE) begin
      irq_enable_q <= setup_wdata_q[N_IRQ-1:0];
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [N_COUNTERS-1:0][31:0] counter_q;
  logic [N_COUNTERS-1:0][ 7:0] counter_step;
  logic                        counter_clear;

  assign counter_clear = write_commit && addr == CNT_CLEAR;

  // The two losses that depend on a host pop in the same cycle are counted
  // one cycle late, because the pop decode from apb_paddr and the 32-bit
  // add do not fit one cycle. A clear in the cycle of the loss still wins.
  logic cpl_lost_q;
  logic err_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_lost_q <= 1'b0;
      err_lost_q <= 1'b0;
    end else begin
      cpl_lost_q <= cpl_lost && !counter_clear;
      err_lost_q <= err_lost && !counter_clear;
    end
  end

  always_comb begin
    counter_step = '0;
    counter_step[CNT_CHIRPS] = 8'(timing_regs_count.chirps) + 8'(dma_regs_count.chirps);
    counter_step[CNT_WRITTEN] = 8'(timing_regs_count.written) + 8'(dma_regs_count.written);
    counter_step[CNT_DROPPED] = 8'(timing_regs_count.dropped) + 8'(dma_regs_count.dropped);
    counter_step[CNT_STRAY] = 8'(timing_regs_count.stray) + 8'(dma_regs_count.stray);
    counter_step[CNT_LONG] = 8'(timing_regs_count.long_beats) + 8'(dma_regs_count.long_beats);
    counter_step[CNT_SHORT] = 8'(timing_regs_count.short_chirp) + 8'(dma_regs_count.short_chirp);
    counter_step[CNT_MISALIGNED] = 8'(timing_regs_count.misaligned) + 8'(dma_regs_count.misaligned);
    counter_step[CNT_LATE] = 8'(timing_regs_count.late) + 8'(dma_regs_count.late);
    counter_step[CNT_CLIP] = 8'(timing_regs_count.clip) + 8'(dma_regs_count.clip);
    counter_step[CNT_INPUT_WAIT] = 8'(timing_regs_count.input_wait) + 8'(dma_regs_count.input_wait);
    counter_step[CNT_BRESP] = 8'(timing_regs_count.bresp) + 8'(dma_regs_count.bresp);
    counter_step[CNT_FIT_REJECT] = 8'(timing_regs_count.fit_reject) + 8'(dma_regs_count.fit_reject) +
        8'(est_regs_fit_reject);
    counter_step[CNT_TIMEOUT] = 8'(timing_regs_count.timeout) + 8'(dma_regs_count.timeout);
    counter_step[CNT_STALL] = 8'(!be_en && cbuf_regs_be_busy);
    counter_step[CNT_CPL_LOST] = 8'(cpl_lost_q);
    counter_step[CNT_LOG_LOST] = 8'(err_lost_q) + 8'(timing_regs_err_lost);
    counter_step[CNT_FRAME_FULL] = 8'(timing_regs_frame_full);
    counter_step[CNT_FIT_ACCEPT] = 8'(timing_regs_count.fit_accept) + 8'(dma_regs_count.fit_accept) +
        8'(est_regs_fit_accept);
    counter_step[CNT_STALE] = 8'(timing_regs_count.stale) + 8'(dma_regs_count.stale) +
        8'(est_regs_irq_stale);
  end

  for (genvar k = 0; k < N_COUNTERS; k++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[k] <= '0;
      end else if (counter_clear) begin
        counter_q[k] <= '0;
      end else if (counter_step[k] != '0) begin
        counter_q[k] <= counter_q[k] + 32'(counter_step[k]);
      end
    end
  end

  // ==========================================================================
  // Decode and read data
  // ==========================================================================

  logic [31:0] status;

  always_comb begin
    status        = '0;
    status[0]     = timing_regs_chirp_open;
    status[1]     = cbuf_regs_be_busy;
    status[3:2]   = basis_loaded_q;
    status[5:4]   = basis_busy;
    status[7:6]   = win_busy;
    status[8]     = desc_full;
    status[9]     = regs_desc_empty;
    status[10]    = !cpl_empty;
    status[11]    = !err_empty;
    status[14:12] = cbuf_regs_entries_used;
    status[18:16] = desc_count;
    status[22:20] = cpl_count;
  end

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    read_data = '0;
    unique case (addr)
      ID: begin
        read_data = ID_VALUE;
        read_only = 1'b1;
      end
      BUILD: begin
        read_data = BUILD_VALUE;
        read_only = 1'b1;
      end
      CTRL: read_data = 32'(regs_enable);
      STATUS: begin
        read_data = status;
        read_only = 1'b1;
      end
      IRQ_STATUS: read_data = 32'(irq_status_q);
      IRQ_ENABLE: read_data = 32'(irq_enable_q);
      FRAME_NUMBER: begin
        read_data = timing_frame_number;
        read_only = 1'b1;
      end
      DESC_BASE: read_data = desc_staged_q.base;
      DESC_CSTRIDE: read_data = desc_staged_q.chirp_stride;
      DESC_HSTRIDE: read_data = desc_staged_q.channel_stride;
      DESC_PUSH, CPL_POP, ERR_POP, CNT_CLEAR: read_data = '0;
      CPL_FRAME: begin
        read_data = cpl_empty ? '0 : cpl_head.frame;
        read_only = 1'b1;
      end
      CPL_COUNTS: begin
        read_data = cpl_empty ? '0 : {cpl_head.dropped, cpl_head.written};
        read_only = 1'b1;
      end
      CPL_ERRORS: begin
        read_data = cpl_empty ? '0 : {cpl_head.errors, cpl_head.missing};
        read_only = 1'b1;
      end
      ERR_HEAD: begin
        read_data = err_empty ? '0 : {err_head.source, err_head.chirp, err_head.frame,
                                       err_head.code};
        read_only = 1'b1;
      end
      ERR_DETAIL: begin
        read_data = err_empty ? '0 : err_head.detail;
        read_only = 1'b1;
      end
      ERR_STATUS: read_data = {23'h0, err_overflow, 3'h0, err_count};
      WIN_ADDR: read_data = {19'h0, win_bank_q, 12'(win_index_q)};
      WIN_DATA: read_data = win_wait_q ? 32'(win_regs_rdata) : '0;
      BASIS_ADDR: read_data = {11'h0, basis_matrix_q, 3'h0, basis_bank_q, 16'(basis_index_q)};
      BASIS_DATA: read_data = basis_wait_q ? 32'(est_regs_basis_rdata) : '0;
      BASIS_LOADED: read_data = 32'(basis_loaded_q);
      default: begin
        if (counter_sel) begin
          read_data = counter_q[counter_index];
          read_only = 1'b1;
        end else begin
          mapped    = cfg_hit;
          read_data = cfg_rdata;
        end
      end
    endcase
  end

  // Refusals
  always_comb begin
    refuse = !mapped;
    if (apb_pwrite) begin
      if (apb_pstrb != 4'hF || read_only || cfg_refuse) begin
        refuse = 1'b1;
      end
      if (addr == DESC_PUSH && ((desc_full && !desc_taken) || setup_wdata_q[15:0] == '0)) begin
        refuse = 1'b1;
      end
      if ((addr == CPL_POP && cpl_empty) || (addr == ERR_POP && err_empty)) begin
        refuse = 1'b1;
      end
      if (loaded_blocked) begin
        refuse = 1'b1;
      end
    end
    if (win_data_sel && win_bank_busy && !win_wait_q) begin
      refuse = 1'b1;
    end
    if (basis_data_sel && basis_blocked && !basis_wait_q) begin
      refuse = 1'b1;
    end
  end

  assign apb_pslverr = commit && refuse;
  // Read data follows psel, which is held from the setup phase, so penable
  // and pready stay off this port-to-port path. Table data shows only in the
  // wait cycle. A read refused for a busy table bank already reads zero
  // there, so the gate takes the map decode alone and the bank claims of
  // chirp timing reach the data only through STATUS.
  assign apb_prdata  = apb_psel && !apb_pwrite && mapped ? read_data : '0;

  // pprot is accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot;

endmodule
