// ----------------------------------------------------------------------------
// tb_regs.sv : register file test through an APB task model
// ----------------------------------------------------------------------------

module tb_regs
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_STREAMS  = 4,
    parameter int N_LANES    = 2,
    parameter int LOG2_NMAX  = 11,
    parameter int WATCHDOG   = 200_000
);

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic                                             apb_psel;
  logic                                             apb_penable;
  logic                                             apb_pwrite;
  logic            [APB_ADDR_W-1:0]                 apb_paddr;
  logic            [APB_DATA_W-1:0]                 apb_pwdata;
  logic            [           3:0]                 apb_pstrb;
  logic            [APB_DATA_W-1:0]                 apb_prdata;
  logic                                             apb_pready;
  logic                                             apb_pslverr;
  logic                                             irq;
  logic                                             seq_frame_pulse;
  logic                                             timing_frame_start;
  logic                                             timing_desc_take;
  logic                                             frame_table_full;
  logic            [          31:0]                 timing_frame_number;
  logic                                             regs_enable;
  hrs_timing_cfg_t                                  regs_timing_cfg;
  hrs_profile_t    [N_PROFILES-1:0]                 regs_profiles;
  hrs_coef_t       [N_PROFILES-1:0]                 regs_seeds;
  hrs_cond_cfg_t   [           1:0][N_COND_CFG-1:0] regs_cond_cfg;
  logic                                             regs_cond_parity;
  logic                                             regs_desc_empty;
  hrs_desc_t                                        regs_desc_head;
  logic                                             dma_regs_cpl_valid;
  hrs_completion_t                                  dma_regs_cpl;
  logic                                             dma_regs_cpl_irq;
  logic                                             timing_regs_err_valid;
  hrs_err_rec_t                                     timing_regs_err;
  logic                                             regs_timing_err_ready;
  logic            [  STREAM_W+2:0]                 timing_regs_err_lost;
  logic                                             dma_regs_err_valid;
  hrs_err_rec_t                                     dma_regs_err;
  logic                                             regs_dma_err_ready;
  logic                                             est_regs_err_valid;
  hrs_err_rec_t                                     est_regs_err;
  logic                                             regs_est_err_ready;
  hrs_count_evt_t                                   timing_regs_count;
  hrs_count_evt_t                                   dma_regs_count;
  logic                                             be_en;
  logic                                             est_regs_fit_accept;
  logic                                             est_regs_fit_reject;
  logic                                             timing_regs_irq_dropped;
  logic                                             timing_regs_irq_desc_empty;
  logic                                             timing_regs_frame_full;
  logic                                             dma_regs_irq_bresp;
  logic                                             est_regs_irq_stale;
  logic                                             timing_regs_chirp_open;
  logic            [CBUF_ENTRY_W:0]                 cbuf_regs_entries_used;
  logic            [           1:0]                 cbuf_regs_window_busy;
  logic            [           1:0]                 cbuf_regs_basis_busy;
  logic            [           1:0]                 est_regs_basis_busy;
  logic            [           1:0]                 timing_regs_window_claim;
  logic            [           1:0]                 timing_regs_basis_claim;
  logic                                             cbuf_regs_be_busy;
  logic                                             regs_win_en;
  logic                                             regs_win_we;
  logic                                             regs_win_bank;
  logic            [ LOG2_NMAX-1:0]                 regs_win_addr;
  logic            [   W_WCOEF-1:0]                 regs_win_wdata;
  logic            [   W_WCOEF-1:0]                 win_regs_rdata;
  logic                                             regs_basis_en;
  logic                                             regs_basis_we;
  logic                                             regs_basis_matrix;
  logic                                             regs_basis_bank;
  logic            [ LOG2_NMAX+2:0]                 regs_basis_addr;
  logic            [          17:0]                 regs_basis_wdata;
  logic            [          17:0]                 est_regs_basis_rdata;
  logic            [           1:0]                 regs_est_basis_loaded;
  logic            [N_PROFILES-1:0]                 regs_est_profile_reset;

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
      .apb_pprot                 (3'b000),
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

  // Window table model, one-clock read latency
  logic [W_WCOEF-1:0] window_table[2][1 << LOG2_NMAX];

  always @(posedge clk) begin
    if (regs_win_en && regs_win_we) window_table[regs_win_bank][regs_win_addr] <= regs_win_wdata;
    if (regs_win_en && !regs_win_we) win_regs_rdata <= window_table[regs_win_bank][regs_win_addr];
  end

  // Basis and matrix table model of the estimator, one-clock read latency
  localparam int BASIS_INDEX_W = LOG2_NMAX + 3;
  localparam int BASIS_WORDS = 1 << BASIS_INDEX_W;
  localparam int MATRIX_WORDS = 72;

  logic [17:0] basis_table        [2][ BASIS_WORDS];
  logic [17:0] matrix_table       [2][MATRIX_WORDS];
  int          basis_accesses = 0;

  always @(posedge clk) begin
    if (regs_basis_en) begin
      basis_accesses++;
      if (regs_basis_matrix) begin
        if (regs_basis_addr < (LOG2_NMAX + 3)'(MATRIX_WORDS)) begin
          if (regs_basis_we) matrix_table[regs_basis_bank][regs_basis_addr] <= regs_basis_wdata;
          else est_regs_basis_rdata <= matrix_table[regs_basis_bank][regs_basis_addr];
        end
      end else begin
        if (regs_basis_we) basis_table[regs_basis_bank][regs_basis_addr] <= regs_basis_wdata;
        else est_regs_basis_rdata <= basis_table[regs_basis_bank][regs_basis_addr];
      end
    end
  end

  // Profile fit resets, one entry per cycle with any bit set
  logic [N_PROFILES-1:0] profile_resets[$];

  always @(posedge clk) begin
    if (rst_n && regs_est_profile_reset != '0) profile_resets.push_back(regs_est_profile_reset);
  end

  // ==========================================================================
  // APB task model
  // ==========================================================================

  int errors = 0;
  int unsigned seed;
  int last_waits;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    apb_pstrb   = strb;
    @(negedge clk);
    apb_penable = 1'b1;
    last_waits  = 0;
    forever begin
      @(posedge clk);
      if (apb_pready) break;
      last_waits++;
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // Read data only while a read is selected
  int prdata_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && !(apb_psel && !apb_pwrite)) begin
      prdata_cycles++;
      if (apb_prdata !== '0) fail($sformatf("prdata %h outside a read", apb_prdata));
    end
  end

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input bit refused = 0);
    logic [31:0] rdata;
    bit slverr;
    apb(1'b1, addr, data, 4'hF, rdata, slverr);
    if (slverr != refused)
      fail($sformatf("write %h to %03h: pslverr %0d, expected %0d", data, addr, slverr, refused));
    if (last_waits != 0) fail($sformatf("write to %03h took %0d wait states", addr, last_waits));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, input bit refused = 0);
    bit slverr;
    apb(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr != refused)
      fail($sformatf("read of %03h: pslverr %0d, expected %0d", addr, slverr, refused));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] want,
                             input string what = "");
    logic [31:0] data;
    read(addr, data);
    if (data !== want) fail($sformatf("%s %03h reads %h, expected %h", what, addr, data, want));
  endtask

  // Chirp timing's descriptor take, with the DMA's frame table full flag
  // standing in as frame_table_full
  assign timing_desc_take = timing_frame_start && !regs_desc_empty && !frame_table_full;

  // The pulse at the ports, then chirp timing's frame start one cycle later
  task automatic frame_pulse();
    seq_frame_pulse = 1'b1;
    @(negedge clk);
    seq_frame_pulse    = 1'b0;
    timing_frame_start = 1'b1;
    timing_frame_number++;
    @(negedge clk);
    timing_frame_start = 1'b0;
  endtask

  // ==========================================================================
  // Register table
  // ==========================================================================

  typedef enum {
    RW,
    RO,
    WO,
    W1C,
    SH
  } access_e;

  typedef struct {
    logic [11:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
    string           name;
  } reg_t;

  reg_t regs[$];

  function automatic void add(input logic [11:0] addr, input access_e access,
                              input logic [31:0] reset, input logic [31:0] mask, input string name);
    reg_t r;
    r.addr   = addr;
    r.access = access;
    r.reset  = reset;
    r.mask   = mask;
    r.name   = name;
    regs.push_back(r);
  endfunction

  localparam logic [31:0] BUILD_VALUE = 32'(N_CHANNELS) | (32'(N_STREAMS) << 8) |
      (32'(N_LANES) << 12) | (32'(LOG2_NMAX) << 16);

  function automatic void build_table();
    add(12'h000, RO, 32'h4852_5350, '0, "ID");
    add(12'h004, RO, BUILD_VALUE, '0, "BUILD");
    add(12'h008, RW, 32'h0, 32'h1, "CTRL");
    add(12'h00C, RO, 32'h200, '0, "STATUS");
    add(12'h014, RW, 32'h0, 32'h7F, "IRQ_ENABLE");
    add(12'h018, RO, 32'h0, '0, "FRAME_NUMBER");
    add(12'h020, SH, 32'h0010_1000, 32'hFFFF_FFFF, "TIMING0");
    add(12'h024, SH, 32'h0001_0000, 32'h00FF_FFFF, "TIMING1");
    add(12'h028, SH, 32'h7FFF_0020, 32'h7FFF_00FF, "TIMING2");
    add(12'h040, RW, 32'h0, 32'hFFFF_FFFF, "DESC_BASE");
    add(12'h044, RW, 32'h0, 32'hFFFF_FFFF, "DESC_CSTRIDE");
    add(12'h048, RW, 32'h0, 32'hFFFF_FFFF, "DESC_HSTRIDE");
    add(12'h04C, WO, 32'h0, '0, "DESC_PUSH");
    add(12'h050, RO, 32'h0, '0, "CPL_FRAME");
    add(12'h054, RO, 32'h0, '0, "CPL_COUNTS");
    add(12'h058, RO, 32'h0, '0, "CPL_ERRORS");
    add(12'h05C, WO, 32'h0, '0, "CPL_POP");
    add(12'h060, RO, 32'h0, '0, "ERR_HEAD");
    add(12'h064, RO, 32'h0, '0, "ERR_DETAIL");
    add(12'h068, WO, 32'h0, '0, "ERR_POP");
    add(12'h06C, RW, 32'h0, '0, "ERR_STATUS");
    add(12'h070, RW, 32'h0, 32'h1000 | ((1 << LOG2_NMAX) - 1), "WIN_ADDR");
    add(12'h078, RW, 32'h0, 32'h0011_0000 | ((1 << (LOG2_NMAX + 3)) - 1), "BASIS_ADDR");
    for (int k = 0; k < 15; k++) add(12'h080 + 12'(4 * k), RO, 32'h0, '0, "CNT");
    add(12'h0BC, WO, 32'h0, '0, "CNT_CLEAR");
    add(12'h0C0, RO, 32'h0, '0, "CNT_FIT_ACCEPT");
    add(12'h0C4, RO, 32'h0, '0, "CNT_STALE");
    add(12'h0CC, RW, 32'h0, 32'h3, "BASIS_LOADED");
    add(12'h0D0, RO, 32'h0, '0, "CNT_LOG_LOST");
    add(12'h0D4, RO, 32'h0, '0, "CNT_FRAME_FULL");
    for (int p = 0; p < N_PROFILES; p++) begin
      logic [11:0] b;
      b = 12'h100 + 12'(p * 'h40);
      add(b + 12'h00, SH, 32'h0003_A400, 32'h0037_FFFF, "PROF_SIZE");
      add(b + 12'h04, SH, 32'h0400_0000, 32'h0FFC_07FF, "PROF_BINS");
      add(b + 12'h08, SH, 32'h0, 32'hFFFF_FFFF, "PROF_REF_STEP");
      add(b + 12'h0C, SH, 32'h0, 32'hFFFF_FFFF, "PROF_CURVATURE");
      add(b + 12'h10, SH, 32'h0000_4000, 32'h0000_FF0F, "PROF_MIT");
      add(b + 12'h14, SH, 32'h0000_0040, 32'h0000_FFFF, "PROF_MIT_SEED");
      add(b + 12'h18, SH, 32'h0010_0040, 32'hFFFF_FFFF, "PROF_FIT0");
      add(b + 12'h1C, SH, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "PROF_FIT1");
      add(b + 12'h20, SH, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "PROF_FIT2");
      add(b + 12'h24, SH, 32'h0000_0402, 32'h0000_FF0F, "PROF_FIT3");
      add(b + 12'h28, SH, 32'h0, 32'hFFFF_FFFF, "PROF_SCALE");
      for (int j = 0; j < N_FD; j++) begin
        add(12'h200 + 12'(p * 'h80 + 8 * j), SH, 32'h0, 32'hFFFF_FFFF, "SEED_LO");
        add(12'h204 + 12'(p * 'h80 + 8 * j), SH, 32'h0, 32'h0000_FFFF, "SEED_HI");
      end
    end
    for (int c = 0; c <= N_CHANNELS; c++) begin
      logic [11:0] b;
      b = c == N_CHANNELS ? 12'h600 : 12'h400 + 12'(c * 'h20);
      add(b + 12'h00, SH, 32'h0001_0000, 32'h0003_FFFF, "IQ_A");
      add(b + 12'h04, SH, 32'h0, 32'h0003_FFFF, "IQ_B");
      add(b + 12'h08, SH, 32'h0, 32'h0003_FFFF, "IQ_C");
      add(b + 12'h0C, SH, 32'h0001_0000, 32'h0003_FFFF, "IQ_D");
      if (c < N_CHANNELS) begin
        add(b + 12'h10, SH, 32'h0001_0000, 32'h0003_FFFF, "GAIN_RE");
        add(b + 12'h14, SH, 32'h0, 32'h0003_FFFF, "GAIN_IM");
      end
      add(b + 12'h18, SH, 32'h0, 32'h0000_000F, "DC");
    end
  endfunction

  function automatic bit mapped(input logic [11:0] addr);
    if (addr == 12'h010 || addr == 12'h074 || addr == 12'h07C) return 1'b1;
    foreach (regs[i]) if (regs[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Value read back after a write of data, for registers with masks
  function automatic logic [31:0] readback(input reg_t r, input logic [31:0] data);
    logic [31:0] value;
    value = data & r.mask;
    if (r.name == "SEED_HI") value = {{16{data[15]}}, data[15:0]};
    return value;
  endfunction

  // A PROF_SIZE value that is accepted
  function automatic logic [31:0] valid_size();
    int log2n, samples;
    log2n   = MIN_LOG2N + ($urandom % (LOG2_NMAX - MIN_LOG2N + 1));
    samples = 1 + ($urandom % (1 << log2n));
    return 32'(samples) | (32'(log2n) << 12) | (32'(1 + $urandom % 7) << 16) |
        (32'($urandom % 4) << 20) | ($urandom & 32'hFFC0_0000);
  endfunction

  // A PROF_BINS value that keeps a non-empty span below the smallest N
  function automatic logic [31:0] valid_bins();
    return 32'($urandom % (1 << MIN_LOG2N)) | (32'(1 + $urandom % 1023) << 18) |
        ($urandom & 32'hF003_F800);
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_reset_values();
    foreach (regs[i]) expect_read(regs[i].addr, regs[i].reset, {"reset ", regs[i].name});
    expect_read(12'h010, 32'h0, "reset IRQ_STATUS");
  endtask

  task automatic test_access();
    logic [31:0] data, previous;

    // Read and write registers, refusals of read-only ones
    foreach (regs[i]) begin
      reg_t r;
      r = regs[i];
      if (r.name == "CTRL" || r.name == "ERR_STATUS" || r.name == "WIN_ADDR") continue;
      data = r.name == "PROF_SIZE" ? valid_size() : r.name == "PROF_BINS" ? valid_bins() : $urandom;
      case (r.access)
        RO: begin
          read(r.addr, previous);
          write(r.addr, data, 1);
          if (r.addr < 12'h080 || r.addr > 12'h0B8) expect_read(r.addr, previous, "refused write");
        end
        WO: expect_read(r.addr, 32'h0, {"write-only ", r.name});
        default: begin
          write(r.addr, data);
          expect_read(r.addr, readback(r, data), {"written ", r.name});
          apb(1'b1, r.addr, ~data, 4'(1 << ($urandom % 4)), previous, slverr_scratch);
          if (!slverr_scratch) fail($sformatf("partial strobe write to %03h accepted", r.addr));
          expect_read(r.addr, readback(r, data), {"after partial write ", r.name});
          if (r.name == "BASIS_LOADED") write(r.addr, 32'h0);
        end
      endcase
    end

    // Unmapped and unaligned addresses
    for (int k = 0; k < 200; k++) begin
      logic [11:0] addr;
      addr = 12'($urandom);
      if (mapped(addr)) continue;
      read(addr, data, 1);
      if (data != 0) fail($sformatf("refused read of %03h returned %h", addr, data));
      write(addr, $urandom, 1);
    end

    // Sizes out of range are refused
    write(12'h100, 32'h0003_A400);
    write(12'h100, 32'h0003_7400, 1);
    write(12'h100, 32'h0003_0000 | (32'(LOG2_NMAX + 1) << 12) | 1, 1);
    write(12'h100, 32'h0003_A000, 1);
    write(12'h100, 32'h0003_A401, 1);
    write(12'h100, 32'h0000_A400, 1);
    write(12'h100, 32'h0003_8100);
    expect_read(12'h100, 32'h0003_8100, "PROF_SIZE");
    write(12'h100, 32'h0003_A400);

    // Profile writes that would leave the bin span empty are refused
    write(12'h1C0, 32'h0001_8100);
    write(12'h1C4, 32'h0004_0010);
    write(12'h1C4, 32'h0000_0010, 1);
    write(12'h1C4, 32'h0004_0100, 1);
    write(12'h1C0, 32'h0001_9100);
    write(12'h1C4, 32'h0004_0100);
    write(12'h1C0, 32'h0001_8100, 1);
    expect_read(12'h1C0, 32'h0001_9100, "PROF_SIZE after a refused shrink");
    expect_read(12'h1C4, 32'h0004_0100, "PROF_BINS after refused writes");
  endtask

  bit slverr_scratch;

  task automatic test_shadows();
    logic [31:0] late;
    hrs_profile_t profile;
    logic parity;
    hrs_cond_cfg_t [N_COND_CFG-1:0] cond_set;

    // TIMING0 reaches the active copy at the next frame pulse
    late = 32'h0033_0044;
    write(12'h020, late);
    if (regs_timing_cfg.late_window != 16'h1000) fail("shadow reached the active copy early");
    frame_pulse();
    if (regs_timing_cfg.late_window != 16'h0044 || regs_timing_cfg.skew_window != 16'h0033)
      fail("TIMING0 not copied at the frame pulse");

    // A write completing in the cycle of the pulse at the ports waits for
    // the following pulse
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = 12'h020;
    apb_pwdata = 32'h0055_0066;
    apb_pstrb  = 4'hF;
    @(negedge clk);
    apb_penable     = 1'b1;
    seq_frame_pulse = 1'b1;
    @(negedge clk);
    apb_psel           = 1'b0;
    apb_penable        = 1'b0;
    seq_frame_pulse    = 1'b0;
    timing_frame_start = 1'b1;
    timing_frame_number++;
    @(negedge clk);
    timing_frame_start = 1'b0;
    if (regs_timing_cfg.late_window != 16'h0044) fail("write in the pulse cycle copied at once");
    expect_read(12'h020, 32'h0055_0066, "shadow after a write in the pulse cycle");
    frame_pulse();
    if (regs_timing_cfg.late_window != 16'h0066) fail("write in the pulse cycle never copied");

    // A write completing in the cycle of the frame start, one cycle after the
    // pulse, also waits for the following pulse
    apb_psel = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr = 12'h020;
    apb_pwdata = 32'h0077_0088;
    apb_pstrb = 4'hF;
    seq_frame_pulse = 1'b1;
    @(negedge clk);
    apb_penable        = 1'b1;
    seq_frame_pulse    = 1'b0;
    timing_frame_start = 1'b1;
    timing_frame_number++;
    @(negedge clk);
    apb_psel           = 1'b0;
    apb_penable        = 1'b0;
    timing_frame_start = 1'b0;
    if (regs_timing_cfg.late_window != 16'h0066)
      fail("write in the frame-start cycle copied at once");
    frame_pulse();
    if (regs_timing_cfg.late_window != 16'h0088)
      fail("write in the frame-start cycle never copied");

    // Profile, seed and conditioner sets
    profile = regs_profiles[1];
    write(12'h140, 32'h0004_9100);
    write(12'h144, 32'h0104_0010);
    write(12'h200 + 12'h80 + 8 * 2, 32'hDEAD_BEEF);
    write(12'h204 + 12'h80 + 8 * 2, 32'h0000_8001);
    write(12'h400 + 12'h20 * 12'(N_CHANNELS - 1), 32'h0002_1234);
    write(12'h618, 32'h0000_0007);
    parity   = regs_cond_parity;
    cond_set = regs_cond_cfg[parity];
    if (regs_profiles[1] != profile) fail("profile changed before the pulse");
    frame_pulse();
    profile = regs_profiles[1];
    if (profile.samples != 12'h100 || profile.log2n != 4'd9 || profile.order != 3'd4)
      fail("PROF_SIZE not copied");
    if (profile.bin_first != 11'h10 || profile.bin_count != 12'h104) fail("PROF_BINS not copied");
    if (regs_seeds[1][2] != {16'h8001, 32'hDEAD_BEEF})
      fail($sformatf("seed reads %h", regs_seeds[1][2]));
    if (regs_cond_parity == parity) fail("conditioner parity did not flip");
    if (regs_cond_cfg[!parity][N_CHANNELS-1].a != 18'h21234)
      fail("conditioner shadow not loaded into the next set");
    if (regs_cond_cfg[parity] != cond_set) fail("running conditioner set changed");
    if (regs_cond_cfg[!parity][COND_REF_CFG].dc_shift != 4'd7) fail("reference DC not loaded");
    frame_pulse();
    if (regs_cond_cfg[parity][N_CHANNELS-1].a != 18'h21234)
      fail("second set not loaded at the following pulse");
  endtask

  task automatic test_descriptors();
    logic [31:0] status;
    write(12'h040, 32'h1000_0040);
    write(12'h044, 32'h0001_0000);
    write(12'h048, 32'h0000_1000);
    write(12'h04C, 32'h0000_0000, 1);
    for (int k = 0; k < 4; k++) write(12'h04C, 32'h0001_0000 | 32'(k + 1));
    write(12'h04C, 32'h0000_0009, 1);
    read(12'h00C, status);
    if (status[8] != 1 || status[9] != 0 || status[18:16] != 4)
      fail($sformatf("STATUS %h with a full descriptor queue", status));
    if (regs_desc_empty || regs_desc_head.chirp_count != 1 || !regs_desc_head.irq_enable ||
        regs_desc_head.base != 32'h1000_0040 || regs_desc_head.chirp_stride != 32'h0001_0000 ||
        regs_desc_head.channel_stride != 32'h0000_1000)
      fail("descriptor head wrong");
    for (int k = 0; k < 4; k++) begin
      if (regs_desc_head.chirp_count != 16'(k + 1)) fail("descriptors out of order");
      frame_pulse();
    end
    if (!regs_desc_empty) fail("descriptor queue not empty after four pulses");
    frame_pulse();
    expect_read(12'h00C, 32'h200, "STATUS after the queue drained");
  endtask

  task automatic completion(input int frame);
    dma_regs_cpl_valid = 1'b1;
    dma_regs_cpl = '{
        frame: 32'(frame),
        written: 16'(frame + 1),
        dropped: 16'(frame + 2),
        missing: 16'(frame + 3),
        errors: 16'(frame + 4)
    };
    dma_regs_cpl_irq = frame[0];
    @(negedge clk);
    dma_regs_cpl_valid = 1'b0;
  endtask

  task automatic test_completions();
    write(12'h05C, 0, 1);
    for (int f = 1; f <= 5; f++) completion(f);
    expect_read(12'h0B8, 1, "CNT_CPL_LOST");
    expect_read(12'h060, 32'(ERR_CPL_OVF) | (32'd5 << 4), "CPL_OVF record");
    expect_read(12'h064, 5, "CPL_OVF detail");
    write(12'h068, 0);
    for (int f = 1; f <= 4; f++) begin
      expect_read(12'h050, f, "CPL_FRAME");
      expect_read(12'h054, {16'(f + 2), 16'(f + 1)}, "CPL_COUNTS");
      expect_read(12'h058, {16'(f + 4), 16'(f + 3)}, "CPL_ERRORS");
      write(12'h05C, 0);
    end
    expect_read(12'h050, 0, "CPL_FRAME when empty");
    write(12'h05C, 0, 1);
  endtask

  function automatic hrs_err_rec_t record(input int code, input int tag);
    hrs_err_rec_t r;
    r.code   = hrs_err_code_e'(code);
    r.frame  = 12'(tag);
    r.chirp  = 12'(tag + 1);
    r.source = CHANNEL_W'(tag);
    r.detail = 32'(tag * 3);
    return r;
  endfunction

  task automatic test_error_log();
    hrs_err_rec_t want[$];
    logic [31:0] data;
    write(12'h068, 0, 1);

    // Three sources in one cycle land in order, one a cycle
    timing_regs_err_valid = 1'b1;
    timing_regs_err = record(1, 1);
    dma_regs_err_valid = 1'b1;
    dma_regs_err = record(11, 2);
    est_regs_err_valid = 1'b1;
    est_regs_err = record(12, 3);
    while (timing_regs_err_valid || dma_regs_err_valid || est_regs_err_valid) begin
      @(posedge clk);
      if (timing_regs_err_valid && regs_timing_err_ready) begin
        want.push_back(timing_regs_err);
        @(negedge clk) timing_regs_err_valid = 1'b0;
      end else if (dma_regs_err_valid && regs_dma_err_ready) begin
        want.push_back(dma_regs_err);
        @(negedge clk) dma_regs_err_valid = 1'b0;
      end else if (est_regs_err_valid && regs_est_err_ready) begin
        want.push_back(est_regs_err);
        @(negedge clk) est_regs_err_valid = 1'b0;
      end else begin
        @(negedge clk);
      end
    end

    // Fill the log and lose one record
    for (int k = 3; k < 17; k++) begin
      timing_regs_err_valid = 1'b1;
      timing_regs_err = record(1 + k % 14, k);
      if (k < 16) want.push_back(timing_regs_err);
      @(negedge clk);
    end
    timing_regs_err_valid = 1'b0;
    expect_read(12'h06C, 32'h110, "ERR_STATUS when full");
    expect_read(12'h0D0, 1, "CNT_LOG_LOST after one record lost");
    write(12'h06C, 32'h100);
    expect_read(12'h06C, 32'h010, "ERR_STATUS after clearing");
    foreach (want[k]) begin
      expect_read(12'h060, {want[k].source, want[k].chirp, want[k].frame, 4'(want[k].code)},
                  "ERR_HEAD");
      expect_read(12'h064, want[k].detail, "ERR_DETAIL");
      write(12'h068, 0);
    end
    expect_read(12'h06C, 0, "ERR_STATUS when empty");
    read(12'h010, data);
    if (!data[IRQ_ERROR] || !data[IRQ_LOG_OVF]) fail("ERROR or LOG_OVF not set");
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    write(12'h010, 32'h7F);
    expect_read(12'h010, 0, "IRQ_STATUS after clearing");
    write(12'h014, 32'h7F);

    timing_regs_irq_dropped = 1'b1;
    timing_regs_irq_desc_empty = 1'b1;
    dma_regs_irq_bresp = 1'b1;
    est_regs_irq_stale = 1'b1;
    @(negedge clk);
    timing_regs_irq_dropped = 1'b0;
    timing_regs_irq_desc_empty = 1'b0;
    dma_regs_irq_bresp = 1'b0;
    est_regs_irq_stale = 1'b0;
    completion(7);
    expect_read(12'h010,
                (1 << IRQ_FRAME_DONE) | (1 << IRQ_BRESP) | (1 << IRQ_STALE) |
                (1 << IRQ_DROPPED) | (1 << IRQ_DESC_EMPTY),
                "IRQ_STATUS");
    if (!irq) fail("irq low with enabled status");
    write(12'h014, 32'h0);
    if (irq) fail("irq high with everything masked");
    write(12'h014, 32'h20);

    // An event in the cycle of its clearing write keeps the bit
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = 12'h010;
    apb_pwdata = 32'h7F;
    apb_pstrb  = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    timing_regs_irq_dropped = 1'b1;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    timing_regs_irq_dropped = 1'b0;
    expect_read(12'h010, 1 << IRQ_DROPPED, "IRQ_STATUS after a clear with an event");
    if (!irq) fail("irq low after the event");
    write(12'h010, 32'h20);
    if (irq) fail("irq high after clearing");
    write(12'h05C, 0);
  endtask

  // Counter offsets in map order, CNT_CLEAR left out
  localparam int N_COUNTERS = 19;

  function automatic logic [11:0] counter_addr(input int k);
    if (k == 17) return 12'h0D0;
    if (k == 18) return 12'h0D4;
    return k < 15 ? 12'h080 + 12'(4 * k) : 12'h0C0 + 12'(4 * (k - 15));
  endfunction

  task automatic test_counters();
    int want[N_COUNTERS];
    for (int k = 0; k < N_COUNTERS; k++) want[k] = 0;
    write(12'h0BC, 0);
    for (int t = 0; t < 40; t++) begin
      timing_regs_count = '0;
      dma_regs_count = '0;
      for (int b = 0; b < $bits(hrs_count_evt_t); b++) begin
        timing_regs_count[b] = $urandom % 2;
        dma_regs_count[b] = $urandom % 2;
      end
      be_en = $urandom % 2;
      cbuf_regs_be_busy = $urandom % 2;
      est_regs_fit_accept = $urandom % 2;
      est_regs_fit_reject = $urandom % 2;
      est_regs_irq_stale = $urandom % 2;
      timing_regs_frame_full = $urandom % 2;
      want[18] += timing_regs_frame_full;
      want[0] += timing_regs_count.chirps + dma_regs_count.chirps;
      want[1] += timing_regs_count.written + dma_regs_count.written;
      want[2] += timing_regs_count.dropped + dma_regs_count.dropped;
      want[3] += timing_regs_count.stray + dma_regs_count.stray;
      want[4] += timing_regs_count.long_beats + dma_regs_count.long_beats;
      want[5] += timing_regs_count.short_chirp + dma_regs_count.short_chirp;
      want[6] += timing_regs_count.misaligned + dma_regs_count.misaligned;
      want[7] += timing_regs_count.late + dma_regs_count.late;
      want[8] += timing_regs_count.clip + dma_regs_count.clip;
      want[9] += timing_regs_count.input_wait + dma_regs_count.input_wait;
      want[10] += timing_regs_count.bresp + dma_regs_count.bresp;
      want[11] += timing_regs_count.fit_reject + dma_regs_count.fit_reject + est_regs_fit_reject;
      want[12] += timing_regs_count.timeout + dma_regs_count.timeout;
      want[13] += !be_en && cbuf_regs_be_busy;
      want[15] += timing_regs_count.fit_accept + dma_regs_count.fit_accept + est_regs_fit_accept;
      want[16] += timing_regs_count.stale + dma_regs_count.stale + est_regs_irq_stale;
      @(negedge clk);
    end
    timing_regs_count = '0;
    dma_regs_count = '0;
    be_en = 1'b1;
    cbuf_regs_be_busy = 1'b0;
    est_regs_fit_accept = 1'b0;
    est_regs_fit_reject = 1'b0;
    est_regs_irq_stale = 1'b0;
    timing_regs_frame_full = 1'b0;
    for (int k = 0; k < N_COUNTERS; k++) begin
      if (k != 14) expect_read(counter_addr(k), want[k], "counter");
    end

    // Estimator pulses alone reach their counters
    want[11] = 0;
    want[15] = 0;
    want[16] = 0;
    write(12'h0BC, 0);
    for (int t = 0; t < 25; t++) begin
      est_regs_fit_accept = t % 3 == 0;
      est_regs_fit_reject = t % 5 == 0;
      est_regs_irq_stale  = t % 7 == 0;
      want[11] += est_regs_fit_reject;
      want[15] += est_regs_fit_accept;
      want[16] += est_regs_irq_stale;
      @(negedge clk);
    end
    est_regs_fit_accept = 1'b0;
    est_regs_fit_reject = 1'b0;
    est_regs_irq_stale  = 1'b0;
    expect_read(12'h0AC, want[11], "CNT_FIT_REJECT");
    expect_read(12'h0C0, want[15], "CNT_FIT_ACCEPT");
    expect_read(12'h0C4, want[16], "CNT_STALE");

    // CNT_CLEAR wins over events in its cycle, and clears every counter
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = 12'h0BC;
    apb_pwdata = $urandom;
    apb_pstrb  = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    est_regs_fit_accept = 1'b1;
    est_regs_fit_reject = 1'b1;
    est_regs_irq_stale = 1'b1;
    timing_regs_count.chirps = 1'b1;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    est_regs_fit_accept = 1'b0;
    est_regs_fit_reject = 1'b0;
    est_regs_irq_stale = 1'b0;
    timing_regs_count = '0;
    for (int k = 0; k < N_COUNTERS; k++) expect_read(counter_addr(k), 0, "cleared counter");
    write(12'h010, 32'h7F);
  endtask

  // A write whose access phase the caller lines up with an event:
  // start_write returns as the access phase begins, end_write closes it
  task automatic start_write(input logic [11:0] addr, input logic [31:0] data);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = addr;
    apb_pwdata  = data;
    apb_pstrb   = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
  endtask

  task automatic end_write(input bit refused, input string what);
    @(posedge clk);
    if (!apb_pready) fail($sformatf("%s: wait state", what));
    if (apb_pslverr != refused)
      fail($sformatf("%s: pslverr %0d, expected %0d", what, apb_pslverr, refused));
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic test_full_queue_pops();
    logic [31:0] data;
    logic [31:0] cpl_lost;
    logic [31:0] log_lost;
    hrs_err_rec_t want[$];
    hrs_err_rec_t extra;

    write(12'h010, 32'h7F);
    read(12'h0B8, cpl_lost);
    read(12'h0D0, log_lost);

    // Completion queue: a completion in the cycle of CPL_POP is kept
    for (int f = 21; f <= 24; f++) completion(f);
    read(12'h00C, data);
    if (data[22:20] != 3'd4) fail($sformatf("STATUS %h with four completions", data));
    start_write(12'h05C, 0);
    dma_regs_cpl_valid = 1'b1;
    dma_regs_cpl = '{frame: 32'd25, written: 16'd26, dropped: 16'd27, missing: 16'd28,
                     errors: 16'd29};
    dma_regs_cpl_irq = 1'b1;
    end_write(0, "CPL_POP beside a completion into a full queue");
    dma_regs_cpl_valid = 1'b0;
    dma_regs_cpl_irq = 1'b0;
    expect_read(12'h0B8, cpl_lost, "CNT_CPL_LOST after a completion beside CPL_POP");
    expect_read(12'h06C, 32'h0, "ERR_STATUS after a completion beside CPL_POP");
    read(12'h00C, data);
    if (data[22:20] != 3'd4) fail($sformatf("STATUS %h after a completion beside CPL_POP", data));
    for (int f = 22; f <= 25; f++) begin
      expect_read(12'h050, f, "CPL_FRAME after a completion beside CPL_POP");
      write(12'h05C, 0);
    end

    // A pop of an empty queue is refused even when a completion arrives
    start_write(12'h05C, 0);
    dma_regs_cpl_valid = 1'b1;
    dma_regs_cpl.frame = 32'd30;
    end_write(1, "CPL_POP of an empty queue beside a completion");
    dma_regs_cpl_valid = 1'b0;
    expect_read(12'h050, 30, "CPL_FRAME after a refused pop");
    write(12'h05C, 0);

    // A completion lost on a full queue: counted, logged, FRAME_DONE kept
    for (int f = 41; f <= 44; f++) completion(f);
    write(12'h010, 32'h7F);
    completion(45);
    expect_read(12'h0B8, cpl_lost + 1, "CNT_CPL_LOST after a fifth completion");
    expect_read(12'h060, 32'(ERR_CPL_OVF) | (32'd45 << 4), "CPL_OVF record");
    expect_read(12'h064, 45, "CPL_OVF detail");
    read(12'h010, data);
    if (!data[IRQ_FRAME_DONE] || !data[IRQ_ERROR] || data[IRQ_LOG_OVF])
      fail($sformatf("IRQ_STATUS %h after a lost completion", data));
    write(12'h068, 0);
    for (int f = 41; f <= 44; f++) begin
      expect_read(12'h050, f, "CPL_FRAME kept beside a lost completion");
      write(12'h05C, 0);
    end
    write(12'h010, 32'h7F);

    // Error log: a record in the cycle of ERR_POP is kept
    for (int k = 0; k < 16; k++) begin
      timing_regs_err_valid = 1'b1;
      timing_regs_err = record(1 + k % 14, 50 + k);
      want.push_back(timing_regs_err);
      @(negedge clk);
    end
    timing_regs_err_valid = 1'b0;
    expect_read(12'h06C, 32'h010, "ERR_STATUS with a full log");
    start_write(12'h068, 0);
    extra = record(10, 70);
    est_regs_err_valid = 1'b1;
    est_regs_err = extra;
    end_write(0, "ERR_POP beside a record into a full log");
    est_regs_err_valid = 1'b0;
    void'(want.pop_front());
    want.push_back(extra);
    expect_read(12'h06C, 32'h010, "ERR_STATUS after a record beside ERR_POP");
    expect_read(12'h0D0, log_lost, "CNT_LOG_LOST after a record beside ERR_POP");
    read(12'h010, data);
    if (data[IRQ_LOG_OVF] || !data[IRQ_ERROR])
      fail($sformatf("IRQ_STATUS %h after a record beside ERR_POP", data));
    foreach (want[k]) begin
      expect_read(12'h060, {want[k].source, want[k].chirp, want[k].frame, 4'(want[k].code)},
                  "ERR_HEAD after a record beside ERR_POP");
      write(12'h068, 0);
    end

    // A pop of an empty log is refused, and the record of that cycle kept
    start_write(12'h068, 0);
    est_regs_err_valid = 1'b1;
    est_regs_err = extra;
    end_write(1, "ERR_POP of an empty log beside a record");
    est_regs_err_valid = 1'b0;
    expect_read(12'h06C, 32'h001, "ERR_STATUS after a refused pop");
    write(12'h068, 0);

    // Descriptor queue: a push in the cycle a frame start takes one is kept
    for (int k = 1; k <= 4; k++) write(12'h04C, 32'(k));
    start_write(12'h04C, 32'd5);
    timing_frame_start = 1'b1;
    timing_frame_number++;
    end_write(0, "DESC_PUSH beside a frame start on a full queue");
    timing_frame_start = 1'b0;
    read(12'h00C, data);
    if (data[18:16] != 3'd4) fail($sformatf("STATUS %h after a push beside a frame start", data));
    for (int k = 2; k <= 5; k++) begin
      if (regs_desc_head.chirp_count != 16'(k)) fail("descriptor lost beside a frame start");
      frame_pulse();
    end
    if (!regs_desc_empty) fail("descriptor queue not empty");
    write(12'h010, 32'h7F);
  endtask

  // A frame start that finds the frame table full takes no descriptor. The
  // head stays, a push to the full queue beside it is refused, and the
  // frame's pulse reaches CNT_FRAME_FULL.
  task automatic test_frame_table_full();
    logic [31:0] data;
    write(12'h0BC, 0);
    for (int k = 1; k <= 4; k++) write(12'h04C, 32'(k));
    frame_table_full = 1'b1;
    start_write(12'h04C, 32'd5);
    timing_frame_start = 1'b1;
    timing_frame_number++;
    end_write(1, "DESC_PUSH beside a frame start on a full queue and a full table");
    timing_frame_start = 1'b0;
    timing_regs_frame_full = 1'b1;
    @(negedge clk);
    timing_regs_frame_full = 1'b0;
    read(12'h00C, data);
    if (data[18:16] != 3'd4 || data[8] != 1'b1)
      fail($sformatf("STATUS %h after a frame start on a full table", data));
    if (regs_desc_head.chirp_count != 16'd1) fail("head descriptor left on a full table");
    expect_read(12'h0D4, 1, "CNT_FRAME_FULL after one refused frame");
    frame_pulse();
    frame_pulse();
    if (regs_desc_head.chirp_count != 16'd1) fail("head descriptor left on a full table");

    // The held descriptor goes to the first frame after the table has room
    frame_table_full = 1'b0;
    for (int k = 1; k <= 4; k++) begin
      if (regs_desc_head.chirp_count != 16'(k)) fail("descriptors out of order after a full table");
      frame_pulse();
    end
    if (!regs_desc_empty) fail("descriptor queue not empty");
    expect_read(12'h0D4, 1, "CNT_FRAME_FULL unchanged by frame starts");
    write(12'h0BC, 0);
    expect_read(12'h0D4, 0, "CNT_FRAME_FULL after CNT_CLEAR");
    write(12'h010, 32'h7F);
  endtask

  // Every counter starts two below the wrap and is stepped across it
  task automatic test_counter_wrap();
    write(12'h0BC, 0);
    force dut.counter_q = {N_COUNTERS{32'hFFFF_FFFE}};
    @(negedge clk);
    release dut.counter_q;
    for (int k = 0; k < N_COUNTERS; k++) expect_read(counter_addr(k), 32'hFFFF_FFFE, "counter");
    timing_regs_count.chirps = 1'b1;
    timing_regs_count.clip = 5;
    timing_regs_err_lost = 3;
    be_en = 1'b0;
    cbuf_regs_be_busy = 1'b1;
    @(negedge clk);
    timing_regs_count.clip = 0;
    timing_regs_err_lost = 0;
    repeat (2) @(negedge clk);
    timing_regs_count = '0;
    be_en = 1'b1;
    cbuf_regs_be_busy = 1'b0;
    expect_read(12'h080, 1, "CNT_CHIRPS across the wrap");
    expect_read(12'h0A0, 3, "CNT_CLIP across the wrap");
    expect_read(12'h0B4, 1, "CNT_STALL across the wrap");
    expect_read(12'h0D0, 1, "CNT_LOG_LOST across the wrap");
    expect_read(12'h084, 32'hFFFF_FFFE, "CNT_WRITTEN without events");
    write(12'h0BC, 0);
    for (int k = 0; k < N_COUNTERS; k++) expect_read(counter_addr(k), 0, "cleared counter");
    write(12'h010, 32'h7F);
  endtask

  task automatic test_status();
    logic [31:0] data;
    for (int used = 0; used <= CBUF_ENTRIES; used++) begin
      cbuf_regs_entries_used = (CBUF_ENTRY_W + 1)'(used);
      read(12'h00C, data);
      if (data[14:12] != 3'(used) || data[3:2] != 2'b00)
        fail($sformatf("STATUS %h with %0d chirp-buffer entries in use", data, used));
    end
    cbuf_regs_entries_used = '0;
    cbuf_regs_basis_busy = 2'b10;
    est_regs_basis_busy = 2'b01;
    read(12'h00C, data);
    if (data[5:4] != 2'b11) fail($sformatf("STATUS %h with both basis banks in use", data));
    cbuf_regs_basis_busy = 2'b00;
    read(12'h00C, data);
    if (data[5:4] != 2'b01) fail($sformatf("STATUS %h with basis bank 0 in the estimator", data));
    est_regs_basis_busy = 2'b00;
    expect_read(12'h00C, 32'h200, "STATUS when idle");
  endtask

  task automatic test_reset_fit();
    profile_resets.delete();
    write(12'h008, 32'h0000_0A01);
    expect_read(12'h008, 32'h1, "CTRL after setting RESET_FIT");
    if (!regs_enable) fail("ENABLE not taken with RESET_FIT");
    write(12'h008, 32'h0000_0500);
    expect_read(12'h008, 32'h0, "CTRL after a second RESET_FIT");
    if (regs_enable) fail("ENABLE not cleared with RESET_FIT");
    write(12'h008, 32'h0000_0000);
    if (profile_resets.size() != 2) begin
      fail($sformatf("%0d cycles of profile resets, expected 2", profile_resets.size()));
    end else begin
      if (profile_resets[0] != 4'b1010) fail($sformatf("reset bits %b", profile_resets[0]));
      if (profile_resets[1] != 4'b0101) fail($sformatf("reset bits %b", profile_resets[1]));
    end
  endtask

  task automatic test_lost_records();
    logic [31:0] data;
    logic [31:0] lost;
    write(12'h010, 32'h7F);
    expect_read(12'h06C, 32'h0, "ERR_STATUS before a loss in chirp timing");
    read(12'h0D0, lost);
    timing_regs_err_lost = 10;
    @(negedge clk);
    timing_regs_err_lost = '0;
    expect_read(12'h0D0, lost + 10, "CNT_LOG_LOST after ten records lost in chirp timing");
    expect_read(12'h06C, 32'h100, "ERR_STATUS after a loss in chirp timing");
    expect_read(12'h010, 1 << IRQ_LOG_OVF, "IRQ_STATUS after a loss in chirp timing");
    write(12'h06C, 32'h100);
    write(12'h010, 32'h7F);
    expect_read(12'h06C, 32'h0, "ERR_STATUS after clearing");

    // A loss in the cycle of the clearing write leaves the flag set
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = 12'h06C;
    apb_pwdata = 32'h100;
    apb_pstrb  = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    timing_regs_err_lost = 1;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    timing_regs_err_lost = '0;
    expect_read(12'h06C, 32'h100, "ERR_STATUS after a loss beside its clear");
    expect_read(12'h0D0, lost + 11, "CNT_LOG_LOST after a loss beside the clear");
    write(12'h06C, 32'h100);
    write(12'h010, 32'h7F);
  endtask

  task automatic test_basis();
    logic [17:0] values   [6];
    logic [17:0] matrix   [4];
    logic [31:0] data;
    int          top;
    int          accesses;
    int          index;
    top = BASIS_WORDS - 3;
    cbuf_regs_basis_busy = 2'b00;
    est_regs_basis_busy = 2'b00;
    accesses = basis_accesses;

    // Basis bank 1, writes that wrap within the index field
    write(12'h078, 32'h0001_0000 | 32'(top));
    expect_read(12'h078, 32'h0001_0000 | 32'(top), "BASIS_ADDR");
    for (int k = 0; k < 6; k++) begin
      data = $urandom;
      values[k] = data[17:0];
      write(12'h07C, data);
    end
    expect_read(12'h078, 32'h0001_0003, "BASIS_ADDR after wrapping");
    for (int k = 0; k < 6; k++) begin
      index = (top + k) % BASIS_WORDS;
      if (basis_table[1][index] !== values[k])
        fail($sformatf(
             "basis bank 1 word %0d holds %h, expected %h", index, basis_table[1][index], values[k]
             ));
    end

    // Reads take one wait state and advance the index the same way
    write(12'h078, 32'h0001_0000 | 32'(top));
    for (int k = 0; k < 6; k++) begin
      expect_read(12'h07C, 32'(values[k]), "BASIS_DATA");
      if (last_waits != 1) fail($sformatf("basis read took %0d wait states", last_waits));
    end
    expect_read(12'h078, 32'h0001_0003, "BASIS_ADDR after reads");
    if (basis_accesses - accesses != 12)
      fail($sformatf("%0d basis port accesses, expected 12", basis_accesses - accesses));

    // Matrix bank 0 from word 68, then the index limit of 72
    write(12'h078, 32'h0010_0000 | 32'd68);
    for (int k = 0; k < 4; k++) begin
      data = $urandom;
      matrix[k] = data[17:0];
      write(12'h07C, data);
    end
    expect_read(12'h078, 32'h0010_0000 | 32'd72, "BASIS_ADDR at the matrix limit");
    accesses = basis_accesses;
    write(12'h07C, 32'h1, 1);
    read(12'h07C, data, 1);
    if (last_waits != 0) fail("refused matrix read took a wait state");
    if (data != 0) fail($sformatf("refused matrix read returned %h", data));
    expect_read(12'h078, 32'h0010_0000 | 32'd72, "BASIS_ADDR after refused accesses");
    write(12'h078, 32'h0010_0000 | 32'd100);
    write(12'h07C, 32'h1, 1);
    if (basis_accesses != accesses) fail("refused matrix access reached the table port");
    write(12'h078, 32'h0010_0000 | 32'd68);
    for (int k = 0; k < 4; k++) begin
      expect_read(12'h07C, 32'(matrix[k]), "matrix word");
      if (last_waits != 1) fail($sformatf("matrix read took %0d wait states", last_waits));
      if (matrix_table[0][68+k] !== matrix[k]) fail("matrix word not in the matrix table");
    end

    // A bank in use in the chirp buffer or the estimator refuses both ways
    for (int source = 0; source < 2; source++) begin
      write(12'h078, 32'h0001_0010);
      if (source == 0) cbuf_regs_basis_busy = 2'b10;
      else est_regs_basis_busy = 2'b10;
      accesses = basis_accesses;
      write(12'h07C, 32'h5, 1);
      read(12'h07C, data, 1);
      if (last_waits != 0) fail("refused basis read took a wait state");
      write(12'h078, 32'h0011_0000);
      write(12'h07C, 32'h5, 1);
      if (basis_accesses != accesses) fail("access to a bank in use reached the table port");
      expect_read(12'h078, 32'h0011_0000, "BASIS_ADDR after refusals");

      // The other bank stays open to the host
      write(12'h078, 32'h0000_0010);
      write(12'h07C, 32'h3_1234);
      expect_read(12'h078, 32'h0000_0011, "BASIS_ADDR after a write to the free bank");
      if (basis_table[0][16] !== 18'h3_1234) fail("write to the free bank lost");
      cbuf_regs_basis_busy = 2'b00;
      est_regs_basis_busy  = 2'b00;
    end
    write(12'h078, 32'h0001_0010);
    write(12'h07C, 32'h5);
    expect_read(12'h078, 32'h0001_0011, "BASIS_ADDR once the bank is free");
    if (basis_table[1][16] !== 18'h5) fail("write once the bank is free lost");
  endtask

  // LOADED from the BASIS_LOADED register, STATUS and the estimator port
  task automatic expect_loaded(input logic [1:0] want, input string what);
    logic [31:0] data;
    expect_read(12'h0CC, 32'(want), {"BASIS_LOADED ", what});
    read(12'h00C, data);
    if (data[3:2] !== want) fail($sformatf("STATUS %h %s, LOADED %b expected", data, what, want));
    if (regs_est_basis_loaded !== want)
      fail($sformatf("estimator LOADED %b %s, expected %b", regs_est_basis_loaded, what, want));
  endtask

  task automatic test_loaded();
    logic [31:0] data;
    bit          slverr;
    cbuf_regs_basis_busy = 2'b00;
    est_regs_basis_busy  = 2'b00;

    // Set and clear by the host, upper bits ignored
    expect_loaded(2'b00, "before any write");
    write(12'h0CC, 32'h1);
    expect_loaded(2'b01, "after setting bank 0");
    write(12'h0CC, 32'hFFFF_FFFE);
    expect_loaded(2'b10, "after a write of bank 1 alone");
    write(12'h0CC, 32'h3);
    expect_loaded(2'b11, "after setting both");

    // A carried-out table write clears its own bank
    write(12'h078, 32'h0000_0008);
    write(12'h07C, 32'h1_0001);
    expect_loaded(2'b10, "after a basis write to bank 0");
    write(12'h078, 32'h0011_0005);
    write(12'h07C, 32'h2_0002);
    expect_loaded(2'b00, "after a matrix write to bank 1");

    // Address writes and table reads leave it alone
    write(12'h0CC, 32'h3);
    write(12'h078, 32'h0001_0008);
    read(12'h07C, data);
    write(12'h078, 32'h0010_0005);
    read(12'h07C, data);
    expect_loaded(2'b11, "after address writes and table reads");

    // Refused table writes leave it alone
    write(12'h078, 32'h0010_0000 | 32'd72);
    write(12'h07C, 32'h5, 1);
    write(12'h078, 32'h0000_0010);
    apb(1'b1, 12'h07C, 32'h5, 4'h7, data, slverr);
    if (!slverr) fail("partial strobe write of BASIS_DATA accepted");
    write(12'h078, 32'h0001_0010);
    cbuf_regs_basis_busy = 2'b10;
    write(12'h07C, 32'h5, 1);
    expect_loaded(2'b11, "after refused table writes");

    // A bank in use keeps its bit, the free bank can change
    write(12'h0CC, 32'h1, 1);
    write(12'h0CC, 32'h0, 1);
    expect_loaded(2'b11, "after refused changes of a bank in use");
    write(12'h0CC, 32'h2);
    expect_loaded(2'b10, "after clearing the free bank");
    write(12'h0CC, 32'h3);
    expect_loaded(2'b11, "after setting the free bank");
    cbuf_regs_basis_busy = 2'b00;
    est_regs_basis_busy  = 2'b01;
    write(12'h0CC, 32'h2, 1);
    write(12'h0CC, 32'h3);
    expect_loaded(2'b11, "with bank 0 in the estimator");
    est_regs_basis_busy = 2'b00;
    write(12'h0CC, 32'h1);
    apb(1'b1, 12'h0CC, 32'h3, 4'hE, data, slverr);
    if (!slverr) fail("partial strobe write of BASIS_LOADED accepted");
    expect_loaded(2'b01, "after a partial strobe write");

    // Chirp timing claims, in the setup cycle, the access cycle or not at all
    claimed_write(12'h0CC, 32'h3, 2'b10, 2'b00, 1'b0);
    expect_loaded(2'b11, "after a write beside a claim that ended");
    claimed_write(12'h0CC, 32'h1, 2'b00, 2'b10, 1'b1);
    claimed_write(12'h0CC, 32'h0, 2'b11, 2'b11, 1'b1);
    expect_loaded(2'b11, "after writes refused by claims");
    claimed_write(12'h0CC, 32'h2, 2'b10, 2'b10, 1'b0);
    expect_loaded(2'b10, "after clearing the unclaimed bank");
    write(12'h0CC, 32'h0);
  endtask

  task automatic test_window();
    logic [17:0] values[8];
    logic [31:0] data;
    int start;
    start = (1 << LOG2_NMAX) - 4;
    cbuf_regs_window_busy = 2'b01;
    write(12'h070, 32'h1000 | 32'(start));
    for (int k = 0; k < 8; k++) begin
      values[k] = 18'($urandom);
      write(12'h074, values[k]);
    end
    expect_read(12'h070, 32'h1000 | 32'(4), "WIN_ADDR after wrapping");
    write(12'h070, 32'h1000 | 32'(start));
    for (int k = 0; k < 8; k++) begin
      expect_read(12'h074, 32'(values[k]), "WIN_DATA");
      if (last_waits != 1) fail($sformatf("table read took %0d wait states", last_waits));
    end

    // A busy bank refuses and keeps its index
    write(12'h070, 32'h0000_0005);
    write(12'h074, 32'h1, 1);
    expect_read(12'h070, 32'h5, "WIN_ADDR after a refused write");
    cbuf_regs_window_busy = 2'b00;
    write(12'h074, 32'h2);
    expect_read(12'h070, 32'h6, "WIN_ADDR after a write");
  endtask

  // Chirp timing claims a bank from the cycle after a chirp pulse. A claim
  // refuses a table access whose access phase falls in a claimed cycle, and
  // a claim that ended before the access phase refuses nothing.
  task automatic claimed_write(input logic [11:0] addr, input logic [31:0] data,
                               input logic [1:0] setup_claim, input logic [1:0] access_claim,
                               input bit refused);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = addr;
    apb_pwdata  = data;
    apb_pstrb   = 4'hF;
    if (addr == 12'h074) timing_regs_window_claim = setup_claim;
    else timing_regs_basis_claim = setup_claim;
    @(negedge clk);
    apb_penable = 1'b1;
    if (addr == 12'h074) timing_regs_window_claim = access_claim;
    else timing_regs_basis_claim = access_claim;
    @(posedge clk);
    if (!apb_pready) fail($sformatf("claimed write to %03h waited", addr));
    if (apb_pslverr != refused)
      fail($sformatf("claimed write to %03h: pslverr %0d, expected %0d", addr, apb_pslverr, refused
           ));
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    timing_regs_window_claim = '0;
    timing_regs_basis_claim = '0;
  endtask

  task automatic test_claims();
    logic [31:0] data;
    int          accesses;

    // STATUS shows claimed banks
    timing_regs_window_claim = 2'b10;
    timing_regs_basis_claim  = 2'b01;
    read(12'h00C, data);
    if (data[7:6] != 2'b10 || data[5:4] != 2'b01)
      fail($sformatf("STATUS %h with window bank 1 and basis bank 0 claimed", data));
    timing_regs_window_claim = '0;
    timing_regs_basis_claim  = '0;

    // Window bank 1, claimed in the setup cycle, the access cycle or not at all
    write(12'h070, 32'h1000 | 32'd9);
    claimed_write(12'h074, 32'h11, 2'b10, 2'b00, 1'b0);
    claimed_write(12'h074, 32'h12, 2'b00, 2'b10, 1'b1);
    claimed_write(12'h074, 32'h13, 2'b10, 2'b10, 1'b1);
    claimed_write(12'h074, 32'h14, 2'b01, 2'b01, 1'b0);
    expect_read(12'h070, 32'h1000 | 32'd11, "WIN_ADDR after claimed writes");
    if (window_table[1][9] !== W_WCOEF'(32'h11) || window_table[1][10] !== W_WCOEF'(32'h14))
      fail("window writes beside claims not carried out");
    timing_regs_window_claim = 2'b10;
    read(12'h074, data, 1);
    if (last_waits != 0) fail("window read of a claimed bank took a wait state");
    timing_regs_window_claim = '0;
    expect_read(12'h070, 32'h1000 | 32'd11, "WIN_ADDR after a refused read");

    // Basis bank 1, the same cycles
    write(12'h078, 32'h0001_0020);
    accesses = basis_accesses;
    claimed_write(12'h07C, 32'h21, 2'b10, 2'b00, 1'b0);
    claimed_write(12'h07C, 32'h22, 2'b00, 2'b10, 1'b1);
    claimed_write(12'h07C, 32'h23, 2'b10, 2'b10, 1'b1);
    claimed_write(12'h07C, 32'h24, 2'b01, 2'b01, 1'b0);
    if (basis_accesses - accesses != 2)
      fail($sformatf("%0d basis port accesses beside claims, expected 2", basis_accesses - accesses
           ));
    expect_read(12'h078, 32'h0001_0022, "BASIS_ADDR after claimed writes");
    expect_read(12'h00C, 32'h200, "STATUS after the claims");
  endtask

  task automatic test_reset_access();
    logic [31:0] data;
    int waits;
    write(12'h0CC, 32'h3);
    expect_loaded(2'b11, "before a second reset");
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b0;
    apb_paddr  = 12'h000;
    @(negedge clk);
    apb_penable = 1'b1;
    waits = 0;
    repeat (3) begin
      if (apb_pready) fail("pready high in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    while (!apb_pready) begin
      @(negedge clk);
      waits++;
    end
    if (apb_prdata != 32'h4852_5350) fail("access held over reset returned the wrong data");
    if (waits != 1) fail($sformatf("access completed %0d cycles after reset", waits));
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    expect_read(12'h020, 32'h0010_1000, "TIMING0 after a second reset");
    expect_loaded(2'b00, "after a second reset");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    timing_frame_start = 1'b0;
    frame_table_full = 1'b0;
    timing_regs_frame_full = 1'b0;
    seq_frame_pulse = 1'b0;
    timing_frame_number = '0;
    dma_regs_cpl_valid = 1'b0;
    dma_regs_cpl = '0;
    dma_regs_cpl_irq = 1'b0;
    timing_regs_err_valid = 1'b0;
    timing_regs_err = '0;
    timing_regs_err_lost = '0;
    dma_regs_err_valid = 1'b0;
    dma_regs_err = '0;
    est_regs_err_valid = 1'b0;
    est_regs_err = '0;
    timing_regs_count = '0;
    dma_regs_count = '0;
    be_en = 1'b1;
    est_regs_fit_accept = 1'b0;
    est_regs_fit_reject = 1'b0;
    timing_regs_irq_dropped = 1'b0;
    timing_regs_irq_desc_empty = 1'b0;
    dma_regs_irq_bresp = 1'b0;
    est_regs_irq_stale = 1'b0;
    timing_regs_chirp_open = 1'b0;
    cbuf_regs_entries_used = '0;
    cbuf_regs_window_busy = '0;
    cbuf_regs_basis_busy = '0;
    est_regs_basis_busy = '0;
    timing_regs_window_claim = '0;
    timing_regs_basis_claim = '0;
    cbuf_regs_be_busy = 1'b0;
    build_table();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_values();
    test_access();
    test_shadows();
    test_descriptors();
    test_completions();
    test_error_log();
    test_lost_records();
    test_interrupts();
    test_counters();
    test_full_queue_pops();
    test_frame_table_full();
    test_counter_wrap();
    test_status();
    test_reset_fit();
    test_window();
    test_basis();
    test_claims();
    test_loaded();
    test_reset_access();

    if (prdata_cycles == 0) fail("prdata never checked outside a read");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
