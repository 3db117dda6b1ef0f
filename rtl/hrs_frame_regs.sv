// ----------------------------------------------------------------------------
// hrs_frame_regs.sv : frame processor APB4 registers and window banks
// ----------------------------------------------------------------------------

module hrs_frame_regs
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // APB4
    input  logic                                     apb_psel,
    input  logic                                     apb_penable,
    input  logic                                     apb_pwrite,
    input  logic                 [FP_APB_ADDR_W-1:0] apb_paddr,
    input  logic                 [FP_APB_DATA_W-1:0] apb_pwdata,
    input  logic                 [              3:0] apb_pstrb,
    input  logic                 [              2:0] apb_pprot,
    output logic                 [FP_APB_DATA_W-1:0] apb_prdata,
    output logic                                     apb_pready,
    output logic                                     apb_pslverr,
    output logic                                     irq,
    // Job sequencer
    output logic                                     regs_job_valid,
    output hrs_job_t                                 regs_job_head,
    input  logic                                     job_regs_pop,
    output logic                                     regs_job_flush,
    input  logic                                     job_regs_cpl_valid,
    input  hrs_job_cpl_t                             job_regs_cpl,
    input  logic                                     job_regs_irq_done,
    input  logic                                     job_regs_err_valid,
    input  hrs_frame_err_rec_t                       job_regs_err,
    input  hrs_frame_count_evt_t                     job_regs_count,
    input  logic                 [              1:0] job_regs_status,
    input  logic                 [             31:0] job_regs_last_frame,
    input  logic                                     job_regs_last_valid,
    input  logic                                     job_regs_range_active_s2,
    input  logic                 [              1:0] job_regs_win_claim,
    // Cube fetch and cube writer
    input  logic                                     fetch_regs_err_valid,
    input  hrs_frame_err_rec_t                       fetch_regs_err,
    input  logic                                     fetch_regs_rresp,
    input  logic                                     write_regs_err_valid,
    input  hrs_frame_err_rec_t                       write_regs_err,
    input  logic                                     write_regs_bresp,
    // Doppler window
    input  logic                 [              9:0] turn_regs_win_addr,
    output logic                 [     W_DWCOEF-1:0] regs_turn_win_coef
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [FP_APB_ADDR_W-1:0] ID = 'h000;
  localparam logic [FP_APB_ADDR_W-1:0] BUILD = 'h004;
  localparam logic [FP_APB_ADDR_W-1:0] CTRL = 'h008;
  localparam logic [FP_APB_ADDR_W-1:0] STATUS = 'h00C;
  localparam logic [FP_APB_ADDR_W-1:0] LAST_FRAME = 'h010;
  localparam logic [FP_APB_ADDR_W-1:0] IRQ_STATUS = 'h014;
  localparam logic [FP_APB_ADDR_W-1:0] IRQ_ENABLE = 'h018;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_CUBE_BASE = 'h040;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_CHIRP_STRIDE = 'h044;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_CHAN_STRIDE = 'h048;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_FRAME = 'h04C;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_EXPECT = 'h050;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_SIZE = 'h054;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_BINS = 'h058;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_MODE = 'h05C;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_ROW_BASE = 'h060;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_ROW_STRIDE = 'h064;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_POWER_BASE = 'h068;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_POWER_STRIDE = 'h06C;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_PUSH = 'h070;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_SLOTS0 = 'h074;
  localparam logic [FP_APB_ADDR_W-1:0] JOB_SLOTS1 = 'h078;
  localparam logic [FP_APB_ADDR_W-1:0] CPL_JOB = 'h080;
  localparam logic [FP_APB_ADDR_W-1:0] CPL_FRAME = 'h084;
  localparam logic [FP_APB_ADDR_W-1:0] CPL_ROWS = 'h088;
  localparam logic [FP_APB_ADDR_W-1:0] CPL_ERRORS = 'h08C;
  localparam logic [FP_APB_ADDR_W-1:0] CPL_POP = 'h090;
  localparam logic [FP_APB_ADDR_W-1:0] ERR_HEAD = 'h0A0;
  localparam logic [FP_APB_ADDR_W-1:0] ERR_DETAIL = 'h0A4;
  localparam logic [FP_APB_ADDR_W-1:0] ERR_POP = 'h0A8;
  localparam logic [FP_APB_ADDR_W-1:0] ERR_STATUS = 'h0AC;
  localparam logic [FP_APB_ADDR_W-1:0] CNT_FIRST = 'h0C0;
  localparam logic [FP_APB_ADDR_W-1:0] CNT_LAST = 'h0E0;
  localparam logic [FP_APB_ADDR_W-1:0] WIN_ADDR = 'h100;
  localparam logic [FP_APB_ADDR_W-1:0] WIN_DATA = 'h104;

  localparam logic [31:0] ID_VALUE = 32'h4852_4650;

  // Slot t on transmitter t
  localparam logic [MAX_SLOTS-1:0][TX_W-1:0] SLOT_TX_RESET = 48'hBA98_7654_3210;
  localparam int SLOTS0_ENTRIES = 8;
  localparam logic [31:0] BUILD_VALUE = {
    12'h000, 4'(LOG2_NDMAX), 2'b00, 2'(N_LANES), 7'h00, 5'(N_CHANNELS)
  };

  // Counter order follows the map from 0x0C0
  typedef enum int unsigned {
    CNT_JOBS        = 0,
    CNT_JOB_REFUSED = 1,
    CNT_REJECTED    = 2,
    CNT_FLUSHED     = 3,
    CNT_MISSING     = 4,
    CNT_RRESP       = 5,
    CNT_BRESP       = 6,
    CNT_CPL_LOST    = 7,
    CNT_LOG_LOST    = 8
  } counter_e;

  localparam int N_COUNTERS = 9;
  localparam int STEP_W = 16;
  localparam int WIN_INDEX_W = $clog2(MAX_CHIRPS);

  // ==========================================================================
  // Access phase
  // ==========================================================================

  logic                     access;
  logic                     out_of_reset_q;
  logic                     commit;
  logic                     write_commit;
  logic                     refuse;
  logic                     decode_refuse;
  logic                     state_refuse;
  logic                     job_room;
  logic                     mapped;
  logic                     read_only;
  logic [FP_APB_DATA_W-1:0] read_data;
  logic [FP_APB_ADDR_W-1:0] addr;
  logic                     counter_sel;
  logic [              3:0] counter_index;

  // Held low through reset, so an access started then waits it out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign access     = apb_psel && apb_penable;
  assign apb_pready = out_of_reset_q;
  assign commit     = access && apb_pready;

  // APB holds address, direction, strobes and write data from the setup
  // phase to the end of the access, so the access phase decodes copies
  // taken before it. The late bus inputs then reach no register enable and
  // the read multiplexer starts from flops. The control copies load in
  // every selected cycle short of the last, so an access whose setup phase
  // fell in reset loads them again in its wait state.
  logic [FP_APB_DATA_W-1:0] setup_wdata_q;
  logic [FP_APB_ADDR_W-1:0] setup_addr_q;
  logic                     setup_write_q;
  logic                     setup_strb_full_q;

  always_ff @(posedge clk) begin
    if (apb_psel && !apb_penable) begin
      setup_wdata_q <= apb_pwdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_addr_q      <= '0;
      setup_write_q     <= 1'b0;
      setup_strb_full_q <= 1'b0;
    end else if (apb_psel && !commit) begin
      setup_addr_q      <= apb_paddr;
      setup_write_q     <= apb_pwrite;
      setup_strb_full_q <= apb_pstrb == 4'hF;
    end
  end

  assign addr          = setup_addr_q;
  assign write_commit  = commit && setup_write_q && !decode_refuse;
  assign counter_sel   = addr >= CNT_FIRST && addr <= CNT_LAST && addr[1:0] == 2'b00;
  assign counter_index = 4'(addr[5:2]);

  // ==========================================================================
  // Staged job
  // ==========================================================================

  hrs_job_t staged_q;
  hrs_job_t push_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q         <= '0;
      staged_q.slot_tx <= SLOT_TX_RESET;
    end else if (write_commit) begin
      unique case (addr)
        JOB_CUBE_BASE:    staged_q.cube_base <= setup_wdata_q;
        JOB_CHIRP_STRIDE: staged_q.chirp_stride <= setup_wdata_q;
        JOB_CHAN_STRIDE:  staged_q.channel_stride <= setup_wdata_q;
        JOB_FRAME:        staged_q.frame <= setup_wdata_q;
        JOB_EXPECT: begin
          staged_q.profile   <= setup_wdata_q[1:0];
          staged_q.log2n     <= setup_wdata_q[7:4];
          staged_q.samples   <= setup_wdata_q[19:8];
          staged_q.bin_first <= setup_wdata_q[30:20];
        end
        JOB_SIZE: begin
          staged_q.chirps <= setup_wdata_q[10:0];
          staged_q.log2nd <= setup_wdata_q[19:16];
        end
        JOB_BINS: begin
          staged_q.bin_offset <= setup_wdata_q[10:0];
          staged_q.rows       <= setup_wdata_q[27:16];
        end
        JOB_MODE: begin
          staged_q.mode       <= hrs_job_mode_e'(setup_wdata_q[1:0]);
          staged_q.slots      <= setup_wdata_q[7:4];
          staged_q.log2b      <= setup_wdata_q[10:8];
          staged_q.win_bank   <= setup_wdata_q[12];
          staged_q.wait_frame <= setup_wdata_q[13];
          staged_q.irq        <= setup_wdata_q[14];
        end
        JOB_ROW_BASE:     staged_q.row_base <= setup_wdata_q;
        JOB_ROW_STRIDE:   staged_q.row_stride <= setup_wdata_q;
        JOB_POWER_BASE:   staged_q.power_base <= setup_wdata_q;
        JOB_POWER_STRIDE: staged_q.power_stride <= setup_wdata_q;
        JOB_SLOTS0:       staged_q.slot_tx[SLOTS0_ENTRIES-1:0] <= setup_wdata_q;
        JOB_SLOTS1: begin
          staged_q.slot_tx[MAX_SLOTS-1:SLOTS0_ENTRIES] <=
              setup_wdata_q[(MAX_SLOTS-SLOTS0_ENTRIES)*TX_W-1:0];
        end
        default:          ;
      endcase
    end
  end

  always_comb begin
    push_data    = staged_q;
    push_data.id = setup_wdata_q[JOB_ID_W-1:0];
  end

  // ==========================================================================
  // Queues and error log
  // ==========================================================================

  logic                     job_full;
  logic               [2:0] job_count;
  hrs_job_cpl_t             cpl_head;
  logic                     cpl_empty;
  logic               [2:0] cpl_count;
  logic                     cpl_lost;
  hrs_frame_err_rec_t       err_head;
  logic                     err_empty;
  logic               [4:0] err_count;
  logic                     err_written;
  logic               [2:0] err_lost;
  logic                     job_push;

  assign job_push = write_commit && addr == JOB_PUSH && job_room;

  hrs_frame_regs_log log (
      .clk                 (clk),
      .rst_n               (rst_n),
      .log_job_push        (job_push),
      .log_job_data        (push_data),
      .job_regs_pop        (job_regs_pop),
      .regs_job_valid      (regs_job_valid),
      .regs_job_head       (regs_job_head),
      .log_job_full        (job_full),
      .log_job_count       (job_count),
      .job_regs_cpl_valid  (job_regs_cpl_valid),
      .job_regs_cpl        (job_regs_cpl),
      .log_cpl_pop         (write_commit && addr == CPL_POP),
      .log_cpl_head        (cpl_head),
      .log_cpl_empty       (cpl_empty),
      .log_cpl_count       (cpl_count),
      .log_cpl_lost        (cpl_lost),
      .job_regs_err_valid  (job_regs_err_valid),
      .job_regs_err        (job_regs_err),
      .fetch_regs_err_valid(fetch_regs_err_valid),
      .fetch_regs_err      (fetch_regs_err),
      .write_regs_err_valid(write_regs_err_valid),
      .write_regs_err      (write_regs_err),
      .log_err_pop         (write_commit && addr == ERR_POP),
      .log_err_head        (err_head),
      .log_err_empty       (err_empty),
      .log_err_count       (err_count),
      .log_err_written     (err_written),
      .log_err_lost        (err_lost)
  );

  // ==========================================================================
  // Flush
  // ==========================================================================

  // The jobs queued at the FLUSH write, less one leaving in that cycle, are
  // removed from the head one per pop
  logic [2:0] flush_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count_q <= '0;
    end else if (write_commit && addr == CTRL && setup_wdata_q[0]) begin
      flush_count_q <= job_count - 3'(job_regs_pop);
    end else if (job_regs_pop && flush_count_q != '0) begin
      flush_count_q <= flush_count_q - 3'd1;
    end
  end

  assign regs_job_flush = flush_count_q != '0;

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [N_FIRQ-1:0] irq_status_q;
  logic [N_FIRQ-1:0] irq_enable_q;
  logic [N_FIRQ-1:0] irq_event;
  logic [N_FIRQ-1:0] irq_clear;
  logic [N_FIRQ-1:0] irq_status_next;
  logic [N_FIRQ-1:0] irq_enable_next;

  always_comb begin
    irq_event                = '0;
    irq_event[FIRQ_JOB_DONE] = job_regs_irq_done;
    irq_event[FIRQ_ERROR]    = err_written;
    irq_event[FIRQ_LOG_OVF]  = err_lost != '0;
    irq_event[FIRQ_RRESP]    = fetch_regs_rresp;
    irq_event[FIRQ_BRESP]    = write_regs_bresp;
    irq_event[FIRQ_REJECT]   = job_regs_count.rejected;
  end

  // An event in the cycle of a clearing write keeps its bit
  assign irq_clear = write_commit && addr == IRQ_STATUS ? setup_wdata_q[N_FIRQ-1:0] : '0;
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_next = write_commit && addr == IRQ_ENABLE ? setup_wdata_q[N_FIRQ-1:0] :
      irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq          <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq          <= |(irq_status_next & irq_enable_next);
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Increments are registered, so every counter adds one cycle after its
  // event and the pop decodes stay off the adders
  logic [N_COUNTERS-1:0][      31:0] counter_q;
  logic [N_COUNTERS-1:0][STEP_W-1:0] step;
  logic [N_COUNTERS-1:0][STEP_W-1:0] step_q;
  logic                              job_refused;

  assign job_refused = commit && setup_write_q && addr == JOB_PUSH && refuse;

  always_comb begin
    step                  = '0;
    step[CNT_JOBS]        = STEP_W'(job_regs_count.job_done);
    step[CNT_JOB_REFUSED] = STEP_W'(job_refused);
    step[CNT_REJECTED]    = STEP_W'(job_regs_count.rejected);
    step[CNT_FLUSHED]     = STEP_W'(job_regs_count.flushed);
    step[CNT_MISSING]     = job_regs_count.missing;
    step[CNT_RRESP]       = STEP_W'(fetch_regs_rresp);
    step[CNT_BRESP]       = STEP_W'(write_regs_bresp);
    step[CNT_CPL_LOST]    = STEP_W'(cpl_lost);
    step[CNT_LOG_LOST]    = STEP_W'(err_lost);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= step;
    end
  end

  for (genvar k = 0; k < N_COUNTERS; k++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[k] <= '0;
      end else if (step_q[k] != '0) begin
        counter_q[k] <= counter_q[k] + 32'(step_q[k]);
      end
    end
  end

  // ==========================================================================
  // Window banks
  // ==========================================================================

  logic [WIN_INDEX_W-1:0]               win_index_q;
  logic                                 win_bank_q;
  logic                                 win_write;
  logic                                 turn_bank_q;
  logic [            1:0][W_DWCOEF-1:0] bank_rdata;

  assign win_write = write_commit && addr == WIN_DATA && !job_regs_win_claim[win_bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_index_q <= '0;
      win_bank_q  <= 1'b0;
    end else if (write_commit && addr == WIN_ADDR) begin
      win_index_q <= setup_wdata_q[WIN_INDEX_W-1:0];
      win_bank_q  <= setup_wdata_q[12];
    end else if (win_write) begin
      win_index_q <= win_index_q + WIN_INDEX_W'(1);
    end
  end

  // The host writes only a bank out of use and the corner turn reads only
  // a bank in use, so the two never meet on one RAM port
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = win_write && win_bank_q == bank[0];
    assign bank_read  = turn_regs_win_addr[9] == bank[0] && job_regs_win_claim[bank];

    hrs_ram_sp #(
        .DEPTH(MAX_CHIRPS),
        .WIDTH(W_DWCOEF)
    ) window (
        .clk      (clk),
        .ram_en   (bank_write || bank_read),
        .ram_we   (bank_write),
        .ram_addr (bank_write ? win_index_q : turn_regs_win_addr[WIN_INDEX_W-1:0]),
        .ram_wdata(setup_wdata_q[W_DWCOEF-1:0]),
        .ram_rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_bank_q <= 1'b0;
    end else begin
      turn_bank_q <= turn_regs_win_addr[9];
    end
  end

  assign regs_turn_win_coef = bank_rdata[turn_bank_q];

  // ==========================================================================
  // Decode and read data
  // ==========================================================================

  logic [31:0] status;

  always_comb begin
    status        = '0;
    status[0]     = job_regs_status[0];
    status[1]     = job_regs_status[1];
    status[2]     = job_regs_last_valid;
    status[3]     = job_regs_range_active_s2;
    status[6:4]   = job_count;
    status[10:8]  = cpl_count;
    status[13:12] = job_regs_win_claim;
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
      STATUS: begin
        read_data = status;
        read_only = 1'b1;
      end
      LAST_FRAME: begin
        read_data = job_regs_last_frame;
        read_only = 1'b1;
      end
      IRQ_STATUS: read_data = 32'(irq_status_q);
      IRQ_ENABLE: read_data = 32'(irq_enable_q);
      JOB_CUBE_BASE: read_data = staged_q.cube_base;
      JOB_CHIRP_STRIDE: read_data = staged_q.chirp_stride;
      JOB_CHAN_STRIDE: read_data = staged_q.channel_stride;
      JOB_FRAME: read_data = staged_q.frame;
      JOB_EXPECT: begin
        read_data = {
          1'b0, staged_q.bin_first, staged_q.samples, staged_q.log2n, 2'b00, staged_q.profile
        };
      end
      JOB_SIZE: read_data = {12'h000, staged_q.log2nd, 5'h00, staged_q.chirps};
      JOB_BINS: read_data = {4'h0, staged_q.rows, 5'h00, staged_q.bin_offset};
      JOB_MODE: begin
        read_data = {
          17'h00000,
          staged_q.irq,
          staged_q.wait_frame,
          staged_q.win_bank,
          1'b0,
          staged_q.log2b,
          staged_q.slots,
          2'b00,
          staged_q.mode
        };
      end
      JOB_ROW_BASE: read_data = staged_q.row_base;
      JOB_ROW_STRIDE: read_data = staged_q.row_stride;
      JOB_POWER_BASE: read_data = staged_q.power_base;
      JOB_POWER_STRIDE: read_data = staged_q.power_stride;
      JOB_SLOTS0: read_data = staged_q.slot_tx[SLOTS0_ENTRIES-1:0];
      JOB_SLOTS1: read_data = 32'(staged_q.slot_tx[MAX_SLOTS-1:SLOTS0_ENTRIES]);
      CTRL, JOB_PUSH, CPL_POP, ERR_POP, WIN_DATA: read_data = '0;
      CPL_JOB: begin
        read_data = cpl_empty ? '0 : {cpl_head.reject_cause, 6'h00, cpl_head.status, cpl_head.id};
        read_only = 1'b1;
      end
      CPL_FRAME: begin
        read_data = cpl_empty ? '0 : cpl_head.frame;
        read_only = 1'b1;
      end
      CPL_ROWS: begin
        read_data = cpl_empty ? '0 : {cpl_head.missing, 4'h0, cpl_head.rows};
        read_only = 1'b1;
      end
      CPL_ERRORS: begin
        read_data = cpl_empty ? '0 : {cpl_head.write_errors, cpl_head.read_errors};
        read_only = 1'b1;
      end
      ERR_HEAD: begin
        read_data = err_empty ? '0 : {err_head.job, 12'h000, err_head.code};
        read_only = 1'b1;
      end
      ERR_DETAIL: begin
        read_data = err_empty ? '0 : err_head.detail;
        read_only = 1'b1;
      end
      ERR_STATUS: begin
        // The lost flag is LOG_OVF itself, set and cleared with it
        read_data = {23'h000000, irq_status_q[FIRQ_LOG_OVF], 3'h0, err_count};
        read_only = 1'b1;
      end
      WIN_ADDR: read_data = {19'h00000, win_bank_q, 3'h0, win_index_q};
      default: begin
        mapped    = counter_sel;
        read_only = 1'b1;
        read_data = counter_sel ? counter_q[counter_index] : '0;
      end
    endcase
  end

  // Refusals. Those that read queue state are applied only to their own
  // register's strobe, and a pop of an empty queue is dropped by the queue
  // itself, so the job sequencer's pop reaches no other register.
  assign decode_refuse = !mapped || (setup_write_q && (!setup_strb_full_q || read_only));
  assign job_room = !job_full || job_regs_pop;

  always_comb begin
    state_refuse = 1'b0;
    if (setup_write_q) begin
      unique case (addr)
        JOB_PUSH: state_refuse = !job_room;
        CPL_POP:  state_refuse = cpl_empty;
        ERR_POP:  state_refuse = err_empty;
        WIN_DATA: state_refuse = job_regs_win_claim[win_bank_q];
        default:  ;
      endcase
    end
  end

  assign refuse = decode_refuse || state_refuse;
  assign apb_pslverr = commit && refuse;

  // A read is refused only at an unmapped address, so the write refusals,
  // which wait for the job sequencer's pop, stay off the read data
  assign apb_prdata = access && !apb_pwrite && mapped ? read_data : '0;

  // pprot is accepted and ignored, and the job sequencer's count events
  // carry no read or write responses
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot, job_regs_count.rresp, job_regs_count.bresp};

endmodule
