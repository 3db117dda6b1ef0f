// ----------------------------------------------------------------------------
// tb_frame_ctrl.sv : registers and job sequencer together over APB
// ----------------------------------------------------------------------------

module tb_frame_ctrl
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2,
    parameter int WATCHDOG   = 50_000
);

  // ==========================================================================
  // Clock, reset and DUTs
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic                                        apb_psel;
  logic                                        apb_penable;
  logic                                        apb_pwrite;
  logic                 [          11:0]       apb_paddr;
  logic                 [          31:0]       apb_pwdata;
  logic                 [          31:0]       apb_prdata;
  logic                                        apb_pready;
  logic                                        apb_pslverr;
  logic                                        irq;
  logic                                        range_done_valid;
  logic                 [          31:0]       range_done_number;
  logic                                        range_active;
  logic                                        regs_job_valid;
  hrs_job_t                                    regs_job_head;
  logic                                        job_regs_pop;
  logic                                        regs_job_flush;
  logic                                        job_regs_cpl_valid;
  hrs_job_cpl_t                                job_regs_cpl;
  logic                                        job_regs_irq_done;
  logic                                        job_regs_err_valid;
  hrs_frame_err_rec_t                          job_regs_err;
  hrs_frame_count_evt_t                        job_regs_count;
  logic                 [           1:0]       job_regs_status;
  logic                 [          31:0]       job_regs_last_frame;
  logic                                        job_regs_last_valid;
  logic                                        job_regs_range_active_s2;
  logic                 [           1:0]       job_regs_win_claim;
  hrs_job_run_t         [JOB_COPIES-1:0]       job_run;
  logic                                        job_fetch_hdr_valid;
  logic                                        job_fetch_hdr_copy;
  logic                                        fetch_job_hdr_ready;
  logic                                        fetch_job_hdr_valid;
  logic                 [   CHIRP_W-1:0]       fetch_job_hdr_chirp;
  logic                 [          15:0][31:0] fetch_job_hdr_words;
  logic                                        fetch_job_hdr_done;
  logic                                        job_fetch_tile_valid;
  hrs_tile_t                                   job_fetch_tile;
  logic                                        fetch_job_reads_done;
  logic                                        job_fetch_lookup_used;
  logic signed          [   SHIFT_W-1:0]       job_fetch_lookup_shift;
  logic                                        job_turn_lookup_used;
  logic                 [  W_DWCOEF-1:0]       regs_turn_win_coef;
  logic                                        write_job_done;
  logic                                        write_job_done_copy;

  hrs_frame_regs #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (4'hF),
      .apb_pprot               (3'b000),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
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
      .fetch_regs_err_valid    (1'b0),
      .fetch_regs_err          ('0),
      .fetch_regs_rresp        (1'b0),
      .write_regs_err_valid    (1'b0),
      .write_regs_err          ('0),
      .write_regs_bresp        (1'b0),
      .turn_regs_win_addr      (10'd0),
      .regs_turn_win_coef      (regs_turn_win_coef)
  );

  hrs_frame_job #(
      .N_CHANNELS(N_CHANNELS)
  ) job (
      .clk                      (clk),
      .rst_n                    (rst_n),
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
      .fetch_job_hdr_error      (1'b0),
      .fetch_job_hdr_done       (fetch_job_hdr_done),
      .job_fetch_tile_valid     (job_fetch_tile_valid),
      .job_fetch_tile           (job_fetch_tile),
      .fetch_job_tile_ready     (1'b1),
      .fetch_job_lookup_valid   (1'b0),
      .fetch_job_lookup_copy    (1'b0),
      .fetch_job_lookup_chirp   ('0),
      .job_fetch_lookup_used    (job_fetch_lookup_used),
      .job_fetch_lookup_shift   (job_fetch_lookup_shift),
      .fetch_job_reads_done     (fetch_job_reads_done),
      .fetch_job_read_error     (1'b0),
      .fetch_job_read_error_copy(1'b0),
      .turn_job_lookup_copy     (1'b0),
      .turn_job_lookup_chirp    ('0),
      .job_turn_lookup_used     (job_turn_lookup_used),
      .write_job_done           (write_job_done),
      .write_job_done_copy      (write_job_done_copy),
      .write_job_error          (1'b0),
      .write_job_error_copy     (1'b0)
  );

  // ==========================================================================
  // APB model
  // ==========================================================================

  localparam logic [11:0] CTRL = 'h008;
  localparam logic [11:0] STATUS = 'h00C;
  localparam logic [11:0] IRQ_STATUS = 'h014;
  localparam logic [11:0] JOB_FRAME = 'h04C;
  localparam logic [11:0] JOB_EXPECT = 'h050;
  localparam logic [11:0] JOB_SIZE = 'h054;
  localparam logic [11:0] JOB_BINS = 'h058;
  localparam logic [11:0] JOB_MODE = 'h05C;
  localparam logic [11:0] JOB_PUSH = 'h070;
  localparam logic [11:0] CPL_JOB = 'h080;
  localparam logic [11:0] CPL_FRAME = 'h084;
  localparam logic [11:0] CPL_ROWS = 'h088;
  localparam logic [11:0] CPL_POP = 'h090;
  localparam logic [11:0] ERR_HEAD = 'h0A0;
  localparam logic [11:0] ERR_DETAIL = 'h0A4;
  localparam logic [11:0] ERR_POP = 'h0A8;
  localparam logic [11:0] CNT_JOBS = 'h0C0;
  localparam logic [11:0] CNT_REJECTED = 'h0C8;
  localparam logic [11:0] CNT_FLUSHED = 'h0CC;
  localparam logic [11:0] WIN_ADDR = 'h100;
  localparam logic [11:0] WIN_DATA = 'h104;

  int          errors = 0;
  int unsigned seed;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit slverr);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (!apb_pready);
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input bit refused = 0);
    logic [31:0] rdata;
    bit slverr;
    apb(1'b1, addr, data, rdata, slverr);
    if (slverr != refused)
      fail($sformatf("write %h to %03h: pslverr %0d, expected %0d", data, addr, slverr, refused));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    bit slverr;
    apb(1'b0, addr, 0, data, slverr);
    if (data !== want || slverr)
      fail($sformatf("%s: %03h reads %h, expected %h", what, addr, data, want));
  endtask

  // A job of two chirps over ten rows; every header matches
  task automatic push(input logic [15:0] id, input logic [31:0] frame, input bit wait_frame,
                      input bit win_bank = 1'b0, input logic [3:0] log2nd = 4'd4);
    write(JOB_FRAME, frame);
    write(JOB_EXPECT, {1'b0, 11'd7, 12'd512, 4'd9, 2'b00, 2'd1});
    write(JOB_SIZE, {12'h000, log2nd, 5'h00, 11'd2});
    write(JOB_BINS, {4'h0, 12'd10, 5'h00, 11'd0});
    write(JOB_MODE, {17'h0, 1'b1, wait_frame, win_bank, 12'h0});
    write(JOB_PUSH, 32'(id));
  endtask

  task automatic expect_cpl(input logic [15:0] id, input hrs_job_status_e status,
                            input logic [7:0] cause, input logic [31:0] frame,
                            input logic [11:0] rows, input string what);
    expect_read(CPL_JOB, {cause, 6'h00, status, id}, {what, " CPL_JOB"});
    expect_read(CPL_FRAME, frame, {what, " CPL_FRAME"});
    expect_read(CPL_ROWS, {16'h0, 4'h0, rows}, {what, " CPL_ROWS"});
    write(CPL_POP, 0);
  endtask

  // ==========================================================================
  // Fetch and writer models
  // ==========================================================================

  bit hold_writer = 1'b0;
  int writer_copies[$];

  initial begin
    int copy;
    fetch_job_hdr_ready  = 1'b0;
    fetch_job_hdr_valid  = 1'b0;
    fetch_job_hdr_chirp  = '0;
    fetch_job_hdr_words  = '0;
    fetch_job_hdr_done   = 1'b0;
    fetch_job_reads_done = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && job_fetch_hdr_valid) begin
        copy = int'(job_fetch_hdr_copy);
        fetch_job_hdr_ready = 1'b1;
        @(negedge clk);
        fetch_job_hdr_ready = 1'b0;
        for (int k = 0; k < 2; k++) begin
          fetch_job_hdr_valid     = 1'b1;
          fetch_job_hdr_chirp     = CHIRP_W'(k);
          fetch_job_hdr_words     = '0;
          fetch_job_hdr_words[0]  = job_run[copy].frame;
          fetch_job_hdr_words[1]  = {8'h00, 4'd9, 2'b00, 2'd1, 16'(k)};
          fetch_job_hdr_words[2]  = {4'h0, 12'd100, 4'h0, 12'd512};
          fetch_job_hdr_words[3]  = 32'd7;
          fetch_job_hdr_words[13] = 32'd25;
          fetch_job_hdr_done      = k == 1;
          @(negedge clk);
        end
        fetch_job_hdr_valid = 1'b0;
        fetch_job_hdr_done  = 1'b0;
        while (!(job_fetch_tile_valid && job_fetch_tile.last)) @(negedge clk);
        @(negedge clk);
        fetch_job_reads_done = 1'b1;
        writer_copies.push_back(copy);
        @(negedge clk);
        fetch_job_reads_done = 1'b0;
      end
    end
  end

  initial begin
    int copy;
    write_job_done      = 1'b0;
    write_job_done_copy = 1'b0;
    forever begin
      @(negedge clk);
      if (writer_copies.size() != 0) begin
        copy = writer_copies.pop_front();
        repeat (5) @(negedge clk);
        while (hold_writer) @(negedge clk);
        write_job_done      = 1'b1;
        write_job_done_copy = copy[0];
        @(negedge clk);
        write_job_done = 1'b0;
      end
    end
  end

  task automatic wait_idle();
    repeat (5) @(negedge clk);
    while (regs_job_valid || job_regs_status[0]) @(negedge clk);
    repeat (5) @(negedge clk);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_jobs();
    push(16'hA001, 32'd10, 1'b0);
    push(16'hA002, 32'd11, 1'b0);
    push(16'hA003, 32'd12, 1'b0);
    wait_idle();
    expect_cpl(16'hA001, JOB_DONE, 0, 32'd10, 12'd10, "first job");
    expect_cpl(16'hA002, JOB_DONE, 0, 32'd11, 12'd10, "second job");
    expect_cpl(16'hA003, JOB_DONE, 0, 32'd12, 12'd10, "third job");
    expect_read(CNT_JOBS, 3, "CNT_JOBS");
    expect_read(STATUS, 32'h0000_0008, "STATUS idle");
  endtask

  // A start in the cycle of the FLUSH write, two jobs behind it flushed
  task automatic test_flush();
    push(16'hB001, 32'd77, 1'b1);
    push(16'hB002, 32'd78, 1'b0);
    push(16'hB003, 32'd79, 1'b0);
    repeat (5) @(negedge clk);
    expect_read(STATUS, 32'h0000_0038, "three jobs waiting");
    // A strobe in cycle t starts the head in cycle t + 4, the access phase
    // of the FLUSH write
    range_done_valid  = 1'b1;
    range_done_number = 32'd77;
    @(negedge clk);
    range_done_valid = 1'b0;
    repeat (2) @(negedge clk);
    write(CTRL, 32'h1);
    wait_idle();
    expect_cpl(16'hB002, JOB_FLUSHED, 0, 32'd78, 12'd0, "first flushed");
    expect_cpl(16'hB003, JOB_FLUSHED, 0, 32'd79, 12'd0, "second flushed");
    expect_cpl(16'hB001, JOB_DONE, 0, 32'd77, 12'd10, "job started in the flush cycle");
    expect_read(CNT_FLUSHED, 2, "CNT_FLUSHED");
  endtask

  task automatic test_reject();
    push(16'hC001, 32'd5, 1'b0, 1'b0, 4'd3);
    wait_idle();
    expect_cpl(16'hC001, JOB_REJECTED, 8'h01, 32'd5, 12'd0, "rejected job");
    expect_read(ERR_HEAD, {16'hC001, 12'h000, 4'(FERR_REJECT)}, "REJECT record");
    expect_read(ERR_DETAIL, 32'h01, "REJECT causes");
    write(ERR_POP, 0);
    expect_read(CNT_REJECTED, 1, "CNT_REJECTED");
    expect_read(IRQ_STATUS, 32'h23, "JOB_DONE, ERROR and REJECT");
  endtask

  // A window bank is refused while a job names it
  task automatic test_window_claim();
    hold_writer = 1'b1;
    push(16'hD001, 32'd1, 1'b0, 1'b1);
    repeat (30) @(negedge clk);
    write(WIN_ADDR, 32'h0000_1000);
    write(WIN_DATA, 32'h1, 1'b1);
    write(WIN_ADDR, 32'h0000_0000);
    write(WIN_DATA, 32'h1);
    hold_writer = 1'b0;
    wait_idle();
    write(WIN_ADDR, 32'h0000_1000);
    write(WIN_DATA, 32'h1);
    expect_cpl(16'hD001, JOB_DONE, 0, 32'd1, 12'd10, "job on bank 1");
  endtask

  // STATUS bit 3 is range_active two cycles late, and 0 in the first two
  // cycles out of reset. A read started in cycle t returns the bit of t + 1.
  task automatic test_status_active();
    expect_read(STATUS, 32'h0000_0000, "STATUS in the first cycle out of reset");
    expect_read(STATUS, 32'h0000_0008, "STATUS after reset");
    range_active = 1'b0;
    expect_read(STATUS, 32'h0000_0008, "STATUS one cycle after range_active fell");
    expect_read(STATUS, 32'h0000_0000, "STATUS three cycles after range_active fell");
    range_active = 1'b1;
    expect_read(STATUS, 32'h0000_0000, "STATUS one cycle after range_active rose");
    expect_read(STATUS, 32'h0000_0008, "STATUS three cycles after range_active rose");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    apb_psel          = 1'b0;
    apb_penable       = 1'b0;
    apb_pwrite        = 1'b0;
    apb_paddr         = '0;
    apb_pwdata        = '0;
    range_done_valid  = 1'b0;
    range_done_number = '0;
    range_active      = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_status_active();
    test_jobs();
    test_flush();
    test_reject();
    test_window_claim();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
