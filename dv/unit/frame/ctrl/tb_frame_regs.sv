// ----------------------------------------------------------------------------
// tb_frame_regs.sv : frame register test through an APB task model
// ----------------------------------------------------------------------------

module tb_frame_regs
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2,
    parameter int WATCHDOG   = 100_000
);

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic                                     apb_psel;
  logic                                     apb_penable;
  logic                                     apb_pwrite;
  logic                 [FP_APB_ADDR_W-1:0] apb_paddr;
  logic                 [FP_APB_DATA_W-1:0] apb_pwdata;
  logic                 [              3:0] apb_pstrb;
  logic                 [FP_APB_DATA_W-1:0] apb_prdata;
  logic                                     apb_pready;
  logic                                     apb_pslverr;
  logic                                     irq;
  logic                                     regs_job_valid;
  hrs_job_t                                 regs_job_head;
  logic                                     job_regs_pop;
  logic                                     regs_job_flush;
  logic                                     job_regs_cpl_valid;
  hrs_job_cpl_t                             job_regs_cpl;
  logic                                     job_regs_irq_done;
  logic                                     job_regs_err_valid;
  hrs_frame_err_rec_t                       job_regs_err;
  hrs_frame_count_evt_t                     job_regs_count;
  logic                 [              1:0] job_regs_status;
  logic                 [             31:0] job_regs_last_frame;
  logic                                     job_regs_last_valid;
  logic                                     job_regs_range_active_s2;
  logic                 [              1:0] job_regs_win_claim;
  logic                                     fetch_regs_err_valid;
  hrs_frame_err_rec_t                       fetch_regs_err;
  logic                                     fetch_regs_rresp;
  logic                                     write_regs_err_valid;
  hrs_frame_err_rec_t                       write_regs_err;
  logic                                     write_regs_bresp;
  logic                 [              9:0] turn_regs_win_addr;
  logic                 [     W_DWCOEF-1:0] regs_turn_win_coef;

  hrs_frame_regs #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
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
      .fetch_regs_err_valid    (fetch_regs_err_valid),
      .fetch_regs_err          (fetch_regs_err),
      .fetch_regs_rresp        (fetch_regs_rresp),
      .write_regs_err_valid    (write_regs_err_valid),
      .write_regs_err          (write_regs_err),
      .write_regs_bresp        (write_regs_bresp),
      .turn_regs_win_addr      (turn_regs_win_addr),
      .regs_turn_win_coef      (regs_turn_win_coef)
  );

  // ==========================================================================
  // Register map of the datasheet
  // ==========================================================================

  localparam logic [11:0] ID = 'h000;
  localparam logic [11:0] BUILD = 'h004;
  localparam logic [11:0] CTRL = 'h008;
  localparam logic [11:0] STATUS = 'h00C;
  localparam logic [11:0] LAST_FRAME = 'h010;
  localparam logic [11:0] IRQ_STATUS = 'h014;
  localparam logic [11:0] IRQ_ENABLE = 'h018;
  localparam logic [11:0] JOB_CUBE_BASE = 'h040;
  localparam logic [11:0] JOB_CHIRP_STRIDE = 'h044;
  localparam logic [11:0] JOB_CHAN_STRIDE = 'h048;
  localparam logic [11:0] JOB_FRAME = 'h04C;
  localparam logic [11:0] JOB_EXPECT = 'h050;
  localparam logic [11:0] JOB_SIZE = 'h054;
  localparam logic [11:0] JOB_BINS = 'h058;
  localparam logic [11:0] JOB_MODE = 'h05C;
  localparam logic [11:0] JOB_ROW_BASE = 'h060;
  localparam logic [11:0] JOB_ROW_STRIDE = 'h064;
  localparam logic [11:0] JOB_POWER_BASE = 'h068;
  localparam logic [11:0] JOB_POWER_STRIDE = 'h06C;
  localparam logic [11:0] JOB_PUSH = 'h070;
  localparam logic [11:0] JOB_SLOTS0 = 'h074;
  localparam logic [11:0] JOB_SLOTS1 = 'h078;
  localparam logic [11:0] CPL_JOB = 'h080;
  localparam logic [11:0] CPL_FRAME = 'h084;
  localparam logic [11:0] CPL_ROWS = 'h088;
  localparam logic [11:0] CPL_ERRORS = 'h08C;
  localparam logic [11:0] CPL_POP = 'h090;
  localparam logic [11:0] ERR_HEAD = 'h0A0;
  localparam logic [11:0] ERR_DETAIL = 'h0A4;
  localparam logic [11:0] ERR_POP = 'h0A8;
  localparam logic [11:0] ERR_STATUS = 'h0AC;
  localparam logic [11:0] CNT_JOBS = 'h0C0;
  localparam logic [11:0] CNT_JOB_REFUSED = 'h0C4;
  localparam logic [11:0] CNT_REJECTED = 'h0C8;
  localparam logic [11:0] CNT_FLUSHED = 'h0CC;
  localparam logic [11:0] CNT_MISSING = 'h0D0;
  localparam logic [11:0] CNT_RRESP = 'h0D4;
  localparam logic [11:0] CNT_BRESP = 'h0D8;
  localparam logic [11:0] CNT_CPL_LOST = 'h0DC;
  localparam logic [11:0] CNT_LOG_LOST = 'h0E0;
  localparam logic [11:0] WIN_ADDR = 'h100;
  localparam logic [11:0] WIN_DATA = 'h104;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C,
    ACC_WO
  } access_e;

  typedef struct {
    logic [11:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;   // bits an RW register keeps
  } reg_t;

  reg_t regs[$];

  task automatic build_table();
    regs = '{
        '{ID, ACC_RO, 32'h4852_4650, 0},
        '{BUILD, ACC_RO, {12'h0, 4'd9, 2'b00, 2'(N_LANES), 7'h0, 5'(N_CHANNELS)}, 0},
        '{CTRL, ACC_WO, 0, 0},
        '{STATUS, ACC_RO, 32'h0000_0008, 0},
        '{LAST_FRAME, ACC_RO, 0, 0},
        '{IRQ_STATUS, ACC_W1C, 0, 0},
        '{IRQ_ENABLE, ACC_RW, 0, 32'h0000_003F},
        '{JOB_CUBE_BASE, ACC_RW, 0, 32'hFFFF_FFFF},
        '{JOB_CHIRP_STRIDE, ACC_RW, 0, 32'hFFFF_FFFF},
        '{JOB_CHAN_STRIDE, ACC_RW, 0, 32'hFFFF_FFFF},
        '{JOB_FRAME, ACC_RW, 0, 32'hFFFF_FFFF},
        '{JOB_EXPECT, ACC_RW, 0, 32'h7FFF_FFF3},
        '{JOB_SIZE, ACC_RW, 0, 32'h000F_07FF},
        '{JOB_BINS, ACC_RW, 0, 32'h0FFF_07FF},
        '{JOB_MODE, ACC_RW, 0, 32'h0000_77F3},
        '{JOB_ROW_BASE, ACC_RW, 0, 32'hFFFF_FFFF},
        '{JOB_ROW_STRIDE, ACC_RW, 0, 32'hFFFF_FFFF},
        '{JOB_POWER_BASE, ACC_RW, 0, 32'hFFFF_FFFF},
        '{JOB_POWER_STRIDE, ACC_RW, 0, 32'hFFFF_FFFF},
        '{JOB_PUSH, ACC_WO, 0, 0},
        '{JOB_SLOTS0, ACC_RW, 32'h7654_3210, 32'hFFFF_FFFF},
        '{JOB_SLOTS1, ACC_RW, 32'h0000_BA98, 32'h0000_FFFF},
        '{CPL_JOB, ACC_RO, 0, 0},
        '{CPL_FRAME, ACC_RO, 0, 0},
        '{CPL_ROWS, ACC_RO, 0, 0},
        '{CPL_ERRORS, ACC_RO, 0, 0},
        '{CPL_POP, ACC_WO, 0, 0},
        '{ERR_HEAD, ACC_RO, 0, 0},
        '{ERR_DETAIL, ACC_RO, 0, 0},
        '{ERR_POP, ACC_WO, 0, 0},
        '{ERR_STATUS, ACC_RO, 0, 0},
        '{CNT_JOBS, ACC_RO, 0, 0},
        '{CNT_JOB_REFUSED, ACC_RO, 0, 0},
        '{CNT_REJECTED, ACC_RO, 0, 0},
        '{CNT_FLUSHED, ACC_RO, 0, 0},
        '{CNT_MISSING, ACC_RO, 0, 0},
        '{CNT_RRESP, ACC_RO, 0, 0},
        '{CNT_BRESP, ACC_RO, 0, 0},
        '{CNT_CPL_LOST, ACC_RO, 0, 0},
        '{CNT_LOG_LOST, ACC_RO, 0, 0},
        '{WIN_ADDR, ACC_RW, 0, 32'h0000_11FF},
        '{WIN_DATA, ACC_WO, 0, 0}
    };
  endtask

  // ==========================================================================
  // APB model
  // ==========================================================================

  int          errors = 0;
  int unsigned seed;
  int          last_waits;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  // Called at a falling edge; the access phase is the next cycle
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
    apb_pwdata  = $urandom();
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input bit refused = 0,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit slverr;
    apb(1'b1, addr, data, strb, rdata, slverr);
    if (slverr != refused)
      fail($sformatf("write %h to %03h: pslverr %0d, expected %0d", data, addr, slverr, refused));
    if (last_waits != 0) fail($sformatf("write to %03h took %0d wait states", addr, last_waits));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, input bit refused = 0);
    bit slverr;
    apb(1'b0, addr, 0, 4'h0, data, slverr);
    if (slverr != refused)
      fail($sformatf("read of %03h: pslverr %0d, expected %0d", addr, slverr, refused));
    if (last_waits != 0) fail($sformatf("read of %03h took %0d wait states", addr, last_waits));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    read(addr, data);
    if (data !== want) fail($sformatf("%s: %03h reads %h, expected %h", what, addr, data, want));
  endtask

  // Read data only while a read is selected
  always @(posedge clk) begin
    if (rst_n && !(apb_psel && !apb_pwrite) && apb_prdata !== '0)
      fail($sformatf("prdata %h outside a read", apb_prdata));
  end

  // ==========================================================================
  // Unit side events, each for one cycle from a falling edge
  // ==========================================================================

  task automatic idle_inputs();
    job_regs_pop         = 1'b0;
    job_regs_cpl_valid   = 1'b0;
    job_regs_cpl         = '0;
    job_regs_irq_done    = 1'b0;
    job_regs_err_valid   = 1'b0;
    job_regs_err         = '0;
    job_regs_count       = '0;
    fetch_regs_err_valid = 1'b0;
    fetch_regs_err       = '0;
    fetch_regs_rresp     = 1'b0;
    write_regs_err_valid = 1'b0;
    write_regs_err       = '0;
    write_regs_bresp     = 1'b0;
  endtask

  function automatic hrs_job_cpl_t random_cpl();
    hrs_job_cpl_t cpl;
    cpl              = '0;
    cpl.id           = $urandom();
    cpl.status       = hrs_job_status_e'($urandom_range(0, 2));
    cpl.reject_cause = $urandom();
    cpl.frame        = $urandom();
    cpl.rows         = $urandom();
    cpl.missing      = $urandom();
    cpl.read_errors  = $urandom();
    cpl.write_errors = $urandom();
    return cpl;
  endfunction

  function automatic hrs_frame_err_rec_t random_rec(input hrs_frame_err_code_e code);
    hrs_frame_err_rec_t rec;
    rec.code   = code;
    rec.job    = $urandom();
    rec.detail = $urandom();
    return rec;
  endfunction

  task automatic push_cpl(input hrs_job_cpl_t cpl);
    job_regs_cpl_valid = 1'b1;
    job_regs_cpl       = cpl;
    @(negedge clk);
    job_regs_cpl_valid = 1'b0;
  endtask

  task automatic pop_job();
    job_regs_pop = 1'b1;
    @(negedge clk);
    job_regs_pop = 1'b0;
  endtask

  // Records of the three units in one cycle, any of them absent
  task automatic records(input bit job, input hrs_frame_err_rec_t job_rec, input bit fetch,
                         input hrs_frame_err_rec_t fetch_rec, input bit wr,
                         input hrs_frame_err_rec_t write_rec);
    job_regs_err_valid   = job;
    job_regs_err         = job_rec;
    fetch_regs_err_valid = fetch;
    fetch_regs_err       = fetch_rec;
    write_regs_err_valid = wr;
    write_regs_err       = write_rec;
    @(negedge clk);
    job_regs_err_valid   = 1'b0;
    fetch_regs_err_valid = 1'b0;
    write_regs_err_valid = 1'b0;
  endtask

  task automatic expect_record(input hrs_frame_err_rec_t rec, input string what);
    expect_read(ERR_HEAD, {rec.job, 12'h000, rec.code}, {what, " ERR_HEAD"});
    expect_read(ERR_DETAIL, rec.detail, {what, " ERR_DETAIL"});
    write(ERR_POP, 0);
  endtask

  task automatic expect_cpl(input hrs_job_cpl_t cpl, input string what);
    expect_read(CPL_JOB, {cpl.reject_cause, 6'h00, cpl.status, cpl.id}, {what, " CPL_JOB"});
    expect_read(CPL_FRAME, cpl.frame, {what, " CPL_FRAME"});
    expect_read(CPL_ROWS, {cpl.missing, 4'h0, cpl.rows}, {what, " CPL_ROWS"});
    expect_read(CPL_ERRORS, {cpl.write_errors, cpl.read_errors}, {what, " CPL_ERRORS"});
    write(CPL_POP, 0);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_reset_values();
    foreach (regs[i]) expect_read(regs[i].addr, regs[i].reset, "reset value");
  endtask

  task automatic test_access();
    logic [31:0] value;
    logic [11:0] unmapped[$] = '{
        12'h01C,
        12'h03C,
        12'h07C,
        12'h094,
        12'h0B0,
        12'h0E4,
        12'h108,
        12'hFFC,
        12'h041,
        12'h0C2
    };
    foreach (regs[i]) begin
      value = $urandom();
      unique case (regs[i].access)
        ACC_RW: begin
          write(regs[i].addr, value);
          expect_read(regs[i].addr, value & regs[i].mask, "RW read back");
          write(regs[i].addr, ~value, 1'b1, 4'h7);
          expect_read(regs[i].addr, value & regs[i].mask, "RW after a partial strobe");
        end
        ACC_RO: begin
          if (regs[i].addr != STATUS) begin
            write(regs[i].addr, value, 1'b1);
            expect_read(regs[i].addr, regs[i].reset, "RO after a write");
          end
        end
        ACC_WO:  expect_read(regs[i].addr, 0, "WO read");
        default: ;
      endcase
    end
    foreach (unmapped[i]) begin
      read(unmapped[i], value, 1'b1);
      if (value != 0) fail($sformatf("unmapped %03h reads %h", unmapped[i], value));
      write(unmapped[i], $urandom(), 1'b1);
    end
    write(IRQ_ENABLE, 0);
    write(WIN_ADDR, 0);
    write(JOB_SLOTS0, slots_model[7:0]);
    write(JOB_SLOTS1, {16'hFFFF, slots_model[11:8]});
  endtask

  // Staged fields and the pushed descriptor
  hrs_job_t job_model[$];
  logic [MAX_SLOTS-1:0][TX_W-1:0] slots_model = 48'hBA98_7654_3210;

  // Half of the pushes keep the table of the previous job
  task automatic stage_slots();
    logic [MAX_SLOTS-1:0][TX_W-1:0] table_new;
    table_new = {$urandom(), $urandom()};
    unique case ($urandom_range(
        0, 3
    ))
      0: begin
        write(JOB_SLOTS0, table_new[7:0]);
        slots_model[7:0] = table_new[7:0];
      end
      1: begin
        write(JOB_SLOTS1, {16'($urandom()), table_new[11:8]});
        slots_model[11:8] = table_new[11:8];
      end
      default: ;
    endcase
  endtask

  task automatic stage_and_push(input logic [15:0] id, input bit refused = 0,
                                input bit pop_in_access = 0);
    hrs_job_t job;
    job.id             = id;
    job.cube_base      = $urandom();
    job.chirp_stride   = $urandom();
    job.channel_stride = $urandom();
    job.frame          = $urandom();
    job.profile        = 2'($urandom());
    job.log2n          = 4'($urandom());
    job.samples        = 12'($urandom());
    job.bin_first      = 11'($urandom());
    job.chirps         = 11'($urandom());
    job.log2nd         = 4'($urandom());
    job.bin_offset     = 11'($urandom());
    job.rows           = 12'($urandom());
    job.mode           = hrs_job_mode_e'($urandom_range(0, 3));
    job.slots          = 4'($urandom());
    job.log2b          = 3'($urandom());
    job.win_bank       = 1'($urandom());
    job.wait_frame     = 1'($urandom());
    job.irq            = 1'($urandom());
    job.row_base       = $urandom();
    job.row_stride     = $urandom();
    job.power_base     = $urandom();
    job.power_stride   = $urandom();
    write(JOB_CUBE_BASE, job.cube_base);
    write(JOB_CHIRP_STRIDE, job.chirp_stride);
    write(JOB_CHAN_STRIDE, job.channel_stride);
    write(JOB_FRAME, job.frame);
    write(JOB_EXPECT, {1'b1, job.bin_first, job.samples, job.log2n, 2'b11, job.profile});
    write(JOB_SIZE, {12'hFFF, job.log2nd, 5'h1F, job.chirps});
    write(JOB_BINS, {4'hF, job.rows, 5'h1F, job.bin_offset});
    write(JOB_MODE, {
          17'h1FFFF,
          job.irq,
          job.wait_frame,
          job.win_bank,
          1'b1,
          job.log2b,
          job.slots,
          2'b11,
          2'(job.mode)
          });
    write(JOB_ROW_BASE, job.row_base);
    write(JOB_ROW_STRIDE, job.row_stride);
    write(JOB_POWER_BASE, job.power_base);
    write(JOB_POWER_STRIDE, job.power_stride);
    stage_slots();
    job.slot_tx = slots_model;
    if (pop_in_access) begin
      fork
        write(JOB_PUSH, {16'hFFFF, id}, refused);
        begin
          @(negedge clk);
          pop_job();
        end
      join
      void'(job_model.pop_front());
    end else begin
      write(JOB_PUSH, {16'hFFFF, id}, refused);
    end
    if (!refused) job_model.push_back(job);
  endtask

  task automatic check_head(input string what);
    if (job_model.size() == 0) begin
      if (regs_job_valid) fail({what, ": job queue not empty"});
    end else if (!regs_job_valid || regs_job_head != job_model[0]) begin
      fail($sformatf("%s: head %p, expected %p", what, regs_job_head, job_model[0]));
    end
  endtask

  // Slot table: back to the identity on reset, read back, pushed as staged
  task automatic test_slots();
    logic [MAX_SLOTS-1:0][TX_W-1:0] table_new;
    table_new = 48'h0123_4567_89AB;
    write(JOB_SLOTS0, table_new[7:0]);
    write(JOB_SLOTS1, 32'hFFFF_0000 | 32'(table_new[11:8]));
    expect_read(JOB_SLOTS0, 32'h4567_89AB, "JOB_SLOTS0 read back");
    expect_read(JOB_SLOTS1, 32'h0000_0123, "JOB_SLOTS1 read back, reserved bits zero");
    write(JOB_SLOTS1, 32'h0000_5555, 1'b1, 4'h3);
    expect_read(JOB_SLOTS1, 32'h0000_0123, "JOB_SLOTS1 after a partial strobe");
    slots_model = table_new;
    for (int j = 0; j < 3; j++) begin
      stage_and_push(16'h5A00 + 16'(j));
      check_head("slot table pushed");
      pop_job();
      void'(job_model.pop_front());
    end
    // A push with the table written just before it
    write(JOB_SLOTS0, 32'hFEDC_BA98);
    slots_model[7:0] = 32'hFEDC_BA98;
    write(JOB_PUSH, 32'h0000_5A10);
    if (!regs_job_valid || regs_job_head.slot_tx != slots_model || regs_job_head.id != 16'h5A10)
      fail($sformatf("head slot table %h, expected %h", regs_job_head.slot_tx, slots_model));
    pop_job();
    // Reset returns the identity
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    expect_read(JOB_SLOTS0, 32'h7654_3210, "JOB_SLOTS0 after reset");
    expect_read(JOB_SLOTS1, 32'h0000_BA98, "JOB_SLOTS1 after reset");
    slots_model = 48'hBA98_7654_3210;
    stage_and_push(16'h5A20);
    check_head("identity table pushed after reset");
    pop_job();
    void'(job_model.pop_front());
  endtask

  task automatic test_job_queue();
    stage_and_push(16'h1111);
    check_head("head in the cycle after the push");
    for (int j = 1; j < 4; j++) stage_and_push(16'h1111 + j);
    expect_read(STATUS, 32'h0000_0048, "STATUS with four jobs");
    check_head("head of four");
    stage_and_push(16'h2222, 1'b1);
    repeat (2) @(negedge clk);
    expect_read(CNT_JOB_REFUSED, 1, "refused push counted");
    stage_and_push(16'h3333, 1'b0, 1'b1);
    check_head("head after a push with a pop in one cycle");
    expect_read(STATUS, 32'h0000_0048, "STATUS still four jobs");
    while (job_model.size() != 0) begin
      check_head("head while popping");
      pop_job();
      void'(job_model.pop_front());
    end
    check_head("after popping every job");
    expect_read(STATUS, 32'h0000_0008, "STATUS empty");
    expect_read(CNT_JOB_REFUSED, 1, "no further refusals");
  endtask

  task automatic count_flush_pops(input int want, input string what);
    int pops;
    pops = 0;
    while (regs_job_flush && pops < 10) begin
      pop_job();
      void'(job_model.pop_front());
      pops++;
    end
    if (pops != want) fail($sformatf("%s: %0d jobs flushed, expected %0d", what, pops, want));
  endtask

  task automatic test_flush();
    for (int j = 0; j < 3; j++) stage_and_push(16'h4000 + j);
    write(CTRL, 32'h0000_0000);
    if (regs_job_flush) fail("CTRL without FLUSH flushed");
    write(CTRL, 32'hFFFF_FFFF);
    count_flush_pops(3, "flush of three");
    check_head("after a flush of three");

    // A job leaving in the cycle of the write is not counted
    for (int j = 0; j < 3; j++) stage_and_push(16'h4100 + j);
    fork
      write(CTRL, 32'h1);
      begin
        @(negedge clk);
        pop_job();
        void'(job_model.pop_front());
      end
    join
    count_flush_pops(2, "flush with a start in its cycle");

    // A push after the write stays queued
    for (int j = 0; j < 2; j++) stage_and_push(16'h4200 + j);
    write(CTRL, 32'h1);
    stage_and_push(16'h4202);
    count_flush_pops(2, "flush then push");
    check_head("job pushed after the flush");
    if (job_model.size() != 1) fail("job pushed after the flush lost");
    pop_job();
    void'(job_model.pop_front());
    write(CTRL, 32'h1);
    if (regs_job_flush) fail("flush of an empty queue");
  endtask

  task automatic test_completions();
    hrs_job_cpl_t cpls  [$];
    hrs_job_cpl_t extra;
    foreach (regs[i]) begin
      if (regs[i].addr >= CPL_JOB && regs[i].addr <= CPL_ERRORS)
        expect_read(regs[i].addr, 0, "CPL register of an empty queue");
    end
    for (int j = 0; j < 4; j++) begin
      cpls.push_back(random_cpl());
      push_cpl(cpls[j]);
    end
    expect_read(STATUS, 32'h0000_0408, "STATUS with four completions");

    // A fifth is lost and logged in the next cycle
    extra = random_cpl();
    push_cpl(extra);
    repeat (2) @(negedge clk);
    expect_read(CNT_CPL_LOST, 1, "lost completion counted");
    expect_read(ERR_STATUS, 1, "CPL_OVF logged");
    expect_record('{FERR_CPL_OVF, extra.id, extra.frame}, "CPL_OVF");

    // A push into the full queue in the cycle of a CPL_POP is kept
    extra = random_cpl();
    fork
      write(CPL_POP, 0);
      begin
        @(negedge clk);
        push_cpl(extra);
      end
    join
    void'(cpls.pop_front());
    cpls.push_back(extra);
    expect_read(CNT_CPL_LOST, 1, "push in the cycle of a pop kept");
    foreach (cpls[j]) expect_cpl(cpls[j], "completion");

    // A CPL_POP of the empty queue is refused even with a push in its cycle
    extra = random_cpl();
    fork
      write(CPL_POP, 0, 1'b1);
      begin
        @(negedge clk);
        push_cpl(extra);
      end
    join
    expect_cpl(extra, "completion pushed with a refused pop");
    write(CPL_POP, 0, 1'b1);
    expect_read(ERR_STATUS, 0, "no record for kept completions");
  endtask

  task automatic test_error_log();
    hrs_frame_err_rec_t recs[$];
    hrs_frame_err_rec_t job_rec;
    hrs_frame_err_rec_t fetch_rec;
    hrs_frame_err_rec_t write_rec;
    hrs_job_cpl_t cpl;
    logic [31:0] lost;

    expect_read(ERR_HEAD, 0, "ERR_HEAD of an empty log");
    expect_read(ERR_DETAIL, 0, "ERR_DETAIL of an empty log");
    write(ERR_POP, 0, 1'b1);

    // Three units in one cycle
    job_rec   = random_rec(FERR_MISSING);
    fetch_rec = random_rec(FERR_RRESP);
    write_rec = random_rec(FERR_BRESP);
    records(1, job_rec, 1, fetch_rec, 1, write_rec);
    records(0, job_rec, 1, fetch_rec, 0, write_rec);
    records(1, write_rec, 0, fetch_rec, 1, job_rec);
    expect_read(ERR_STATUS, 6, "six records");
    expect_record(job_rec, "job first");
    expect_record(fetch_rec, "fetch second");
    expect_record(write_rec, "write third");
    expect_record(fetch_rec, "fetch alone");
    expect_record(write_rec, "job in the second cycle");
    expect_record(job_rec, "write in the second cycle");

    // A lost completion's record goes ahead of the units in the next cycle
    for (int j = 0; j < 4; j++) push_cpl(random_cpl());
    cpl = random_cpl();
    push_cpl(cpl);
    records(1, job_rec, 1, fetch_rec, 1, write_rec);
    expect_record('{FERR_CPL_OVF, cpl.id, cpl.frame}, "CPL_OVF first");
    expect_record(job_rec, "job after CPL_OVF");
    expect_record(fetch_rec, "fetch after CPL_OVF");
    expect_record(write_rec, "write after CPL_OVF");
    for (int j = 0; j < 4; j++) write(CPL_POP, 0);
    write(IRQ_STATUS, 32'h3F);

    // Fill to fifteen, then three in one cycle: one written, two lost
    read(CNT_LOG_LOST, lost);
    for (int j = 0; j < 15; j++) begin
      recs.push_back(random_rec(hrs_frame_err_code_e'($urandom_range(1, 5))));
      records(1, recs[j], 0, recs[j], 0, recs[j]);
    end
    expect_read(ERR_STATUS, 15, "fifteen records");
    expect_read(IRQ_STATUS, 32'h2, "ERROR without a loss");
    job_rec = random_rec(FERR_REJECT);
    records(1, job_rec, 1, fetch_rec, 1, write_rec);
    recs.push_back(job_rec);
    repeat (2) @(negedge clk);
    expect_read(ERR_STATUS, 32'h0000_0110, "full log with a loss");
    expect_read(CNT_LOG_LOST, lost + 2, "two records lost");
    expect_read(IRQ_STATUS, 32'h6, "LOG_OVF");

    // A push into the full log in the cycle of an ERR_POP is kept
    fetch_rec = random_rec(FERR_RRESP);
    fork
      write(ERR_POP, 0);
      begin
        @(negedge clk);
        records(0, job_rec, 1, fetch_rec, 0, write_rec);
      end
    join
    void'(recs.pop_front());
    recs.push_back(fetch_rec);
    expect_read(CNT_LOG_LOST, lost + 2, "record in the cycle of a pop kept");

    // Clearing LOG_OVF clears the lost flag, a loss in the same cycle wins
    fork
      write(IRQ_STATUS, 32'h4);
      begin
        @(negedge clk);
        records(1, job_rec, 0, fetch_rec, 0, write_rec);
      end
    join
    expect_read(ERR_STATUS, 32'h0000_0110, "loss in the cycle of the clear");
    write(IRQ_STATUS, 32'h4);
    expect_read(ERR_STATUS, 32'h0000_0010, "lost flag cleared with LOG_OVF");
    foreach (recs[j]) expect_record(recs[j], "log order");

    // An ERR_POP of the empty log is refused even with a record in its cycle
    fork
      write(ERR_POP, 0, 1'b1);
      begin
        @(negedge clk);
        records(0, job_rec, 0, fetch_rec, 1, write_rec);
      end
    join
    expect_record(write_rec, "record with a refused pop");
    write(IRQ_STATUS, 32'h3F);
  endtask

  task automatic test_counters();
    logic [31:0] start_count[9];
    logic [11:0] addr;
    for (int k = 0; k < 9; k++) read(CNT_JOBS + 12'(4 * k), start_count[k]);
    job_regs_count.job_done = 1'b1;
    job_regs_count.rejected = 1'b1;
    job_regs_count.flushed  = 1'b1;
    job_regs_count.missing  = 16'd300;
    fetch_regs_rresp        = 1'b1;
    write_regs_bresp        = 1'b1;
    @(negedge clk);
    job_regs_count.missing = 16'd65535;
    fetch_regs_rresp       = 1'b0;
    @(negedge clk);
    job_regs_count   = '0;
    write_regs_bresp = 1'b0;
    repeat (2) @(negedge clk);
    expect_read(CNT_JOBS, start_count[0] + 2, "CNT_JOBS");
    expect_read(CNT_REJECTED, start_count[2] + 2, "CNT_REJECTED");
    expect_read(CNT_FLUSHED, start_count[3] + 2, "CNT_FLUSHED");
    expect_read(CNT_MISSING, start_count[4] + 300 + 65535, "CNT_MISSING");
    expect_read(CNT_RRESP, start_count[5] + 1, "CNT_RRESP");
    expect_read(CNT_BRESP, start_count[6] + 2, "CNT_BRESP");
    expect_read(CNT_JOB_REFUSED, start_count[1], "CNT_JOB_REFUSED without refusals");
    expect_read(CNT_CPL_LOST, start_count[7], "CNT_CPL_LOST without losses");
    expect_read(CNT_LOG_LOST, start_count[8], "CNT_LOG_LOST without losses");
    write(IRQ_STATUS, 32'h3F);

    // Wrap at 2^32
    force dut.counter_q = {9{32'hFFFF_FFFE}};
    @(negedge clk);
    release dut.counter_q;
    job_regs_count.missing  = 16'd3;
    job_regs_count.job_done = 1'b1;
    @(negedge clk);
    job_regs_count = '0;
    repeat (2) @(negedge clk);
    expect_read(CNT_MISSING, 1, "CNT_MISSING across the wrap");
    expect_read(CNT_JOBS, 32'hFFFF_FFFF, "CNT_JOBS before the wrap");
    for (int k = 0; k < 9; k++) begin
      addr = CNT_JOBS + 12'(4 * k);
      if (addr != CNT_MISSING && addr != CNT_JOBS)
        expect_read(addr, 32'hFFFF_FFFE, "counter without events");
    end
    force dut.counter_q = '0;
    @(negedge clk);
    release dut.counter_q;
  endtask

  task automatic test_interrupts();
    logic [31:0] status;
    write(IRQ_STATUS, 32'h3F);
    expect_read(IRQ_STATUS, 0, "IRQ_STATUS cleared");
    if (irq) fail("irq with no status");
    job_regs_irq_done = 1'b1;
    @(negedge clk);
    job_regs_irq_done = 1'b0;
    fetch_regs_rresp  = 1'b1;
    @(negedge clk);
    fetch_regs_rresp = 1'b0;
    write_regs_bresp = 1'b1;
    @(negedge clk);
    write_regs_bresp = 1'b0;
    job_regs_count.rejected = 1'b1;
    @(negedge clk);
    job_regs_count.rejected = 1'b0;
    @(negedge clk);
    expect_read(IRQ_STATUS, 32'h39, "JOB_DONE, RRESP, BRESP and REJECT");
    if (irq) fail("irq with nothing enabled");
    write(IRQ_ENABLE, 32'h08);
    if (!irq) fail("irq low with RRESP enabled");
    write(IRQ_STATUS, 32'h08);
    if (irq) fail("irq high after RRESP cleared");

    // An event in the cycle of its clear keeps its bit
    fork
      write(IRQ_STATUS, 32'h08);
      begin
        @(negedge clk);
        fetch_regs_rresp = 1'b1;
        @(negedge clk);
        fetch_regs_rresp = 1'b0;
      end
    join
    expect_read(IRQ_STATUS, 32'h39, "RRESP set in the cycle of its clear");
    if (!irq) fail("irq low after RRESP in the cycle of its clear");
    write(IRQ_ENABLE, 32'h0);
    if (irq) fail("irq high with nothing enabled");
    write(IRQ_STATUS, 32'h3F);
    read(IRQ_STATUS, status);
    if (status != 0) fail("IRQ_STATUS not cleared");
  endtask

  task automatic test_status();
    job_regs_status          = 2'b11;
    job_regs_last_frame      = 32'hCAFE_0123;
    job_regs_last_valid      = 1'b1;
    job_regs_win_claim       = 2'b10;
    job_regs_range_active_s2 = 1'b0;
    @(negedge clk);
    expect_read(STATUS, 32'h0000_2007, "STATUS from the job sequencer");
    expect_read(LAST_FRAME, 32'hCAFE_0123, "LAST_FRAME");
    job_regs_status          = 2'b00;
    job_regs_last_valid      = 1'b0;
    job_regs_win_claim       = 2'b00;
    job_regs_range_active_s2 = 1'b1;
    @(negedge clk);
    expect_read(STATUS, 32'h0000_0008, "STATUS idle");
  endtask

  task automatic test_window();
    logic [17:0] values[4];
    logic [17:0] low[3];
    for (int j = 0; j < 4; j++) values[j] = 18'($urandom());
    write(WIN_ADDR, 32'h0000_11FE);
    for (int j = 0; j < 4; j++) write(WIN_DATA, {14'h3FFF, values[j]});
    expect_read(WIN_ADDR, 32'h0000_1002, "index wraps from 511 to 0");

    // Bank 1 in use: writes refused, the index holds, bank 0 still writable
    job_regs_win_claim = 2'b10;
    @(negedge clk);
    write(WIN_DATA, 32'h1, 1'b1);
    expect_read(WIN_ADDR, 32'h0000_1002, "index after a refused write");
    write(WIN_ADDR, 32'h0000_0005);
    for (int j = 0; j < 3; j++) begin
      low[j] = 18'($urandom());
      write(WIN_DATA, 32'(low[j]));
    end

    // Read back through the corner turn's port
    for (int j = 0; j < 4; j++) begin
      turn_regs_win_addr = {1'b1, 9'((510 + j) % 512)};
      @(negedge clk);
      if (regs_turn_win_coef !== values[j])
        fail(
            $sformatf(
            "bank 1 entry %0d reads %h, expected %h", (510 + j) % 512, regs_turn_win_coef, values[j]
            ));
    end
    job_regs_win_claim = 2'b01;
    for (int j = 0; j < 3; j++) begin
      turn_regs_win_addr = {1'b0, 9'(5 + j)};
      @(negedge clk);
      if (regs_turn_win_coef !== low[j])
        fail($sformatf("bank 0 entry %0d reads %h, expected %h", 5 + j, regs_turn_win_coef, low[j]
             ));
    end
    job_regs_win_claim = 2'b00;

    // A claim raised in the cycle of the access, as at a job start, refuses it
    write(WIN_ADDR, 32'h0000_1000);
    fork
      write(WIN_DATA, 32'h2, 1'b1);
      begin
        @(negedge clk);
        job_regs_win_claim = 2'b10;
        @(negedge clk);
        job_regs_win_claim = 2'b00;
      end
    join
    expect_read(WIN_ADDR, 32'h0000_1000, "index after a write in a start cycle");
    write(WIN_DATA, 32'h3);
    expect_read(WIN_ADDR, 32'h0000_1001, "index after a free write");
  endtask

  // An access started in reset waits and then completes
  task automatic test_reset_access();
    int waits;
    @(negedge clk);
    rst_n = 1'b0;
    apb_psel = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr = IRQ_ENABLE;
    apb_pwdata = 32'h15;
    apb_pstrb = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    repeat (3) begin
      if (apb_pready) fail("pready high in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    waits = 0;
    while (!apb_pready && waits < 10) begin
      @(negedge clk);
      waits++;
    end
    if (waits != 1) fail($sformatf("access completed %0d cycles after reset", waits));
    if (apb_pslverr) fail("access held over reset refused");
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    expect_read(IRQ_ENABLE, 32'h15, "write held over reset");
    expect_read(CNT_JOB_REFUSED, 0, "counter after reset");
    expect_read(ERR_STATUS, 0, "log after reset");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    apb_psel                 = 1'b0;
    apb_penable              = 1'b0;
    apb_pwrite               = 1'b0;
    apb_paddr                = '0;
    apb_pwdata               = '0;
    apb_pstrb                = '0;
    job_regs_range_active_s2 = 1'b1;
    job_regs_status          = '0;
    job_regs_last_frame      = '0;
    job_regs_last_valid      = 1'b0;
    job_regs_win_claim       = '0;
    turn_regs_win_addr       = '0;
    idle_inputs();
    build_table();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_values();
    test_access();
    test_job_queue();
    test_flush();
    test_completions();
    test_error_log();
    test_counters();
    test_interrupts();
    test_status();
    test_window();
    test_slots();
    test_reset_access();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
