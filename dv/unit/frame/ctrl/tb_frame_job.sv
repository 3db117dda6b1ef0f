// ----------------------------------------------------------------------------
// tb_frame_job.sv : job sequencer test with queue, fetch and writer models
// ----------------------------------------------------------------------------

module tb_frame_job
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int WATCHDOG   = 400_000
);

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic                                     range_done_valid;
  logic                 [       31:0]       range_done_number;
  logic                                     range_active;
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
  logic                 [        1:0]       job_regs_status;
  logic                 [       31:0]       job_regs_last_frame;
  logic                                     job_regs_last_valid;
  logic                                     job_regs_range_active_s2;
  logic                 [        1:0]       job_regs_win_claim;
  hrs_job_run_t         [        1:0]       job_run;
  logic                                     job_fetch_hdr_valid;
  logic                                     job_fetch_hdr_copy;
  logic                                     fetch_job_hdr_ready;
  logic                                     fetch_job_hdr_valid;
  logic                 [CHIRP_W-1:0]       fetch_job_hdr_chirp;
  logic                 [       15:0][31:0] fetch_job_hdr_words;
  logic                                     fetch_job_hdr_error;
  logic                                     fetch_job_hdr_done;
  logic                                     job_fetch_tile_valid;
  hrs_tile_t                                job_fetch_tile;
  logic                                     fetch_job_tile_ready;
  logic                                     fetch_job_lookup_valid;
  logic                                     fetch_job_lookup_copy;
  logic                 [CHIRP_W-1:0]       fetch_job_lookup_chirp;
  logic                                     job_fetch_lookup_used;
  logic signed          [SHIFT_W-1:0]       job_fetch_lookup_shift;
  logic                                     fetch_job_reads_done;
  logic                                     fetch_job_read_error;
  logic                                     fetch_job_read_error_copy;
  logic                                     turn_job_lookup_copy;
  logic                 [CHIRP_W-1:0]       turn_job_lookup_chirp;
  logic                                     job_turn_lookup_used;
  logic                                     write_job_done;
  logic                                     write_job_done_copy;
  logic                                     write_job_error;
  logic                                     write_job_error_copy;

  hrs_frame_job #(
      .N_CHANNELS(N_CHANNELS)
  ) dut (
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
  // Bookkeeping
  // ==========================================================================

  int          errors = 0;
  int unsigned seed;
  longint      cycle = 0;
  string       folder;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  // One planned job: its descriptor, headers and expected results
  class JobPlan;
    hrs_job_t              job;
    int                    causes;
    int                    grain;
    int                    slot_chirps;
    bit                    flushed;
    logic     [15:0][31:0] words                                            [$];
    bit                    hdr_error                                        [$];
    bit                    used                                             [$];
    int                    shift                                            [$];
    int                    frame_exp;
    int                    missing;
    bit                    all_missing;
    int                    read_errors;
    int                    write_errors;
    int                    copy;
    bit                    saturate;  // error counts start near their limit
  endclass

  JobPlan expect_order[$];  // every pushed job, in push order
  JobPlan fetch_plans[$];  // jobs expected to start, in start order
  JobPlan writer_plans[$];  // jobs whose reads are all issued
  JobPlan finish_order[$];  // jobs in the order they finish
  longint finish_cycle[$];
  JobPlan done_now = null;  // job whose done pulse is driven

  // ==========================================================================
  // Job queue of the registers
  // ==========================================================================

  hrs_job_t queue_model[$];
  hrs_job_t push_req[$];
  bit flush_req = 1'b0;
  int flush_left = 0;
  longint pop_cycle[$];
  int pop_id[$];

  always @(posedge clk) begin
    if (rst_n) begin
      // A done job finishing in a cycle goes ahead of a job leaving the queue
      if (write_job_done) begin
        if (done_now == null) fail("done pulse without a job");
        else begin
          finish_order.push_back(done_now);
          finish_cycle.push_back(cycle);
        end
      end
      if (job_regs_pop) begin
        if (queue_model.size() == 0) begin
          fail("pop of an empty job queue");
        end else begin
          if (expect_order[pop_cycle.size()].causes != 0 || expect_order[pop_cycle.size()].flushed)
          begin
            finish_order.push_back(expect_order[pop_cycle.size()]);
            finish_cycle.push_back(cycle);
          end
          pop_cycle.push_back(cycle);
          pop_id.push_back(int'(queue_model[0].id));
          void'(queue_model.pop_front());
          if (regs_job_flush) flush_left--;
        end
      end
      if (flush_req) flush_left = queue_model.size();
      if (push_req.size() != 0) queue_model.push_back(push_req.pop_front());
    end
    regs_job_valid <= queue_model.size() != 0;
    regs_job_head  <= queue_model.size() != 0 ? queue_model[0] : '0;
    regs_job_flush <= flush_left != 0;
  end

  // Pushes one job; it is at the head in the next cycle when the queue is empty
  task automatic push_job(input JobPlan plan);
    while (queue_model.size() + push_req.size() >= JOB_QUEUE_DEPTH) @(negedge clk);
    push_req.push_back(plan.job);
    expect_order.push_back(plan);
    if (plan.causes == 0 && !plan.flushed) fetch_plans.push_back(plan);
    @(negedge clk);
  endtask

  task automatic flush_now();
    flush_req = 1'b1;
    @(negedge clk);
    flush_req = 1'b0;
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  hrs_job_cpl_t       cpl_seen           [$];
  longint             cpl_cycle          [$];
  bit                 cpl_irq            [$];
  hrs_frame_err_rec_t err_seen           [$];
  int                 count_done = 0;
  int                 count_rejected = 0;
  int                 count_flushed = 0;
  int                 count_missing = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (job_regs_cpl_valid) begin
        cpl_seen.push_back(job_regs_cpl);
        cpl_cycle.push_back(cycle);
        cpl_irq.push_back(job_regs_irq_done);
      end else if (job_regs_irq_done) begin
        fail("JOB_DONE without a completion");
      end
      if (job_regs_err_valid) err_seen.push_back(job_regs_err);
      count_done += int'(job_regs_count.job_done);
      count_rejected += int'(job_regs_count.rejected);
      count_flushed += int'(job_regs_count.flushed);
      count_missing += int'(job_regs_count.missing);
      if (job_regs_count.rresp || job_regs_count.bresp) fail("job sequencer counts RRESP or BRESP");
    end
  end

  // ==========================================================================
  // Cube fetch model
  // ==========================================================================

  bit          fetch_busy = 1'b0;
  bit          table_known       [2] = '{1'b0, 1'b0};
  bit          table_used        [2]                 [512];
  int unsigned start_copy = 0;

  // The next header pass may only start once the fetch has issued its reads
  always @(posedge clk) begin
    if (rst_n && job_fetch_hdr_valid && fetch_busy)
      fail("header pass requested before the reads were done");
  end

  task automatic check_run_fields(input JobPlan plan, input int copy);
    hrs_job_run_t run;
    run = job_run[copy];
    if (run.id != plan.job.id || run.frame != plan.job.frame ||
        run.cube_base != plan.job.cube_base || run.chirp_stride != plan.job.chirp_stride ||
        run.channel_stride != plan.job.channel_stride || run.bin_offset != plan.job.bin_offset ||
        run.bin_first != plan.job.bin_first || run.chirps != plan.job.chirps ||
        run.log2nd != plan.job.log2nd || run.mode != plan.job.mode || run.slots != plan.job.slots ||
        run.log2b != plan.job.log2b || run.win_bank != plan.job.win_bank ||
        run.rows != plan.job.rows || run.row_base != plan.job.row_base ||
        run.row_stride != plan.job.row_stride || run.power_base != plan.job.power_base ||
        run.power_stride != plan.job.power_stride || run.slot_tx != plan.job.slot_tx)
      fail($sformatf("job %h: job_run[%0d] does not hold its descriptor", plan.job.id, copy));
    if (int'(run.slot_chirps) != plan.slot_chirps)
      fail($sformatf(
           "job %h: M_s %0d, expected %0d (M %0d, T %0d)",
           plan.job.id,
           run.slot_chirps,
           plan.slot_chirps,
           plan.job.chirps,
           plan.job.slots
           ));
    if (int'(run.tile_bins) != plan.grain)
      fail($sformatf("job %h: G %0d, expected %0d", plan.job.id, run.tile_bins, plan.grain));
  endtask

  task automatic fetch_one();
    JobPlan plan;
    int copy;
    int row;
    int chirps;
    bit last;
    hrs_tile_t tile;

    while (!(job_fetch_hdr_valid && rst_n)) @(negedge clk);
    repeat ($urandom_range(
        0, 3
    )) begin
      @(negedge clk);
      if (!job_fetch_hdr_valid) fail("header request withdrawn");
    end
    if (fetch_plans.size() == 0) begin
      fail("header pass of a job that should not start");
      fetch_busy = 1'b0;
      return;
    end
    plan = fetch_plans.pop_front();
    copy = int'(job_fetch_hdr_copy);
    plan.copy = copy;
    if (copy != int'(start_copy[0])) fail($sformatf("job %h took copy %0d", plan.job.id, copy));
    start_copy++;
    if (!job_regs_status[0] || !job_regs_status[1]) fail("status does not show a header pass");
    check_run_fields(plan, copy);
    fetch_job_hdr_ready = 1'b1;
    @(negedge clk);
    fetch_job_hdr_ready = 1'b0;
    fetch_busy = 1'b1;

    // Headers in chirp order, with gaps
    chirps = plan.words.size();
    for (int k = 0; k < chirps; k++) begin
      repeat ($urandom_range(0, 2) == 0 ? $urandom_range(1, 3) : 0) @(negedge clk);
      fetch_job_hdr_valid = 1'b1;
      fetch_job_hdr_chirp = CHIRP_W'(k);
      fetch_job_hdr_words = plan.words[k];
      fetch_job_hdr_error = plan.hdr_error[k];
      fetch_job_hdr_done  = k == chirps - 1 && $urandom_range(0, 1) == 1;
      @(negedge clk);
      fetch_job_hdr_valid = 1'b0;
      fetch_job_hdr_words = {16{$urandom()}};
    end
    if (!fetch_job_hdr_done) begin
      repeat ($urandom_range(0, 3)) @(negedge clk);
      fetch_job_hdr_done = 1'b1;
      @(negedge clk);
    end
    fetch_job_hdr_done = 1'b0;

    // Tiles, with a random ready
    row = 0;
    last = 1'b0;
    while (!last) begin
      fetch_job_tile_ready = $urandom_range(0, 2) != 0;
      @(posedge clk);
      if (job_fetch_tile_valid && fetch_job_tile_ready) begin
        tile = job_fetch_tile;
        if (row == 0) begin
          if (int'(job_run[copy].frame_exp) != plan.frame_exp ||
              int'(job_run[copy].missing) != plan.missing ||
              job_run[copy].all_missing != plan.all_missing)
            fail($sformatf(
                 "job %h: E_f %0d missing %0d all %0d, expected %0d %0d %0d",
                 plan.job.id,
                 job_run[copy].frame_exp,
                 job_run[copy].missing,
                 job_run[copy].all_missing,
                 plan.frame_exp,
                 plan.missing,
                 plan.all_missing
                 ));
          if (job_regs_status[1]) fail("header pass shown while tiles are issued");
        end
        if (int'(tile.copy) != copy || int'(tile.row_first) != row ||
            int'(tile.bin_count) != (plan.job.rows - row < plan.grain ? plan.job.rows - row : plan.grain) ||
            tile.last != (row + plan.grain >= plan.job.rows))
          fail($sformatf(
               "job %h: tile copy %0d row %0d bins %0d last %0d at row %0d",
               plan.job.id,
               tile.copy,
               tile.row_first,
               tile.bin_count,
               tile.last,
               row
               ));
        row += plan.grain;
        last = tile.last;
        if (row > 4096) last = 1'b1;
      end
      @(negedge clk);
    end
    fetch_job_tile_ready = 1'b0;
    for (int k = 0; k < 512; k++) table_used[copy][k] = k < chirps ? plan.used[k] : 1'b0;
    table_known[copy] = 1'b1;

    // Lookups of every chirp and of some past M, back to back
    for (int k = 0; k <= chirps + 2 && k < 512; k++) begin
      fetch_job_lookup_valid = 1'b1;
      fetch_job_lookup_copy  = copy[0];
      fetch_job_lookup_chirp = CHIRP_W'(k);
      @(negedge clk);
      fetch_job_lookup_valid = 1'b0;
      fetch_job_lookup_chirp = CHIRP_W'($urandom());
      if (job_fetch_lookup_used !== (k < chirps ? plan.used[k] : 1'b0))
        fail($sformatf("job %h chirp %0d: used %b", plan.job.id, k, job_fetch_lookup_used));
      if (k < chirps && job_fetch_lookup_shift !== SHIFT_W'(plan.shift[k]))
        fail($sformatf(
             "job %h chirp %0d: shift %0d, expected %0d",
             plan.job.id,
             k,
             job_fetch_lookup_shift,
             plan.shift[k]
             ));
    end

    // Read errors of the job, then its last read
    if (plan.saturate) begin
      if (copy == 0) force dut.read_errors_q[0] = 16'hFFFE;
      else force dut.read_errors_q[1] = 16'hFFFE;
      @(negedge clk);
      if (copy == 0) release dut.read_errors_q[0];
      else release dut.read_errors_q[1];
    end
    for (int e = 0; e < plan.read_errors; e++) begin
      fetch_job_read_error      = 1'b1;
      fetch_job_read_error_copy = copy[0];
      @(negedge clk);
      fetch_job_read_error = 1'b0;
      repeat ($urandom_range(0, 1)) @(negedge clk);
    end
    fetch_job_reads_done = 1'b1;
    writer_plans.push_back(plan);
    fetch_busy = 1'b0;
    @(negedge clk);
    fetch_job_reads_done = 1'b0;
  endtask

  initial begin
    fetch_job_hdr_ready       = 1'b0;
    fetch_job_hdr_valid       = 1'b0;
    fetch_job_hdr_chirp       = '0;
    fetch_job_hdr_words       = '0;
    fetch_job_hdr_error       = 1'b0;
    fetch_job_hdr_done        = 1'b0;
    fetch_job_tile_ready      = 1'b0;
    fetch_job_lookup_valid    = 1'b0;
    fetch_job_lookup_copy     = 1'b0;
    fetch_job_lookup_chirp    = '0;
    fetch_job_reads_done      = 1'b0;
    fetch_job_read_error      = 1'b0;
    fetch_job_read_error_copy = 1'b0;
    @(negedge clk);
    forever fetch_one();
  end

  // ==========================================================================
  // Corner turn lookups, every cycle
  // ==========================================================================

  bit turn_check_q = 1'b0;
  bit turn_used_q;
  int turn_copy_q;
  int turn_chirp_q;
  int turn_checks = 0;

  always @(negedge clk) begin
    if (turn_check_q && table_known[turn_copy_q]) begin
      turn_checks++;
      if (job_turn_lookup_used !== table_used[turn_copy_q][turn_chirp_q])
        fail($sformatf(
             "turn lookup copy %0d chirp %0d: used %b",
             turn_copy_q,
             turn_chirp_q,
             job_turn_lookup_used
             ));
    end
    turn_copy_q = $urandom_range(0, 1);
    turn_chirp_q = $urandom_range(0, 3) == 0 ? $urandom_range(0, 511) : $urandom_range(0, 40);
    turn_check_q = table_known[turn_copy_q];
    turn_job_lookup_copy = turn_copy_q[0];
    turn_job_lookup_chirp = CHIRP_W'(turn_chirp_q);
  end

  // ==========================================================================
  // Cube writer model
  // ==========================================================================

  int writer_delay_max = 40;
  bit writer_hold = 1'b0;

  initial begin
    JobPlan plan;
    write_job_done       = 1'b0;
    write_job_done_copy  = 1'b0;
    write_job_error      = 1'b0;
    write_job_error_copy = 1'b0;
    forever begin
      @(negedge clk);
      if (writer_plans.size() != 0) begin
        while (writer_hold) @(negedge clk);
        plan = writer_plans.pop_front();
        repeat ($urandom_range(0, writer_delay_max)) @(negedge clk);
        if (plan.saturate) begin
          if (plan.copy == 0) force dut.write_errors_q[0] = 16'hFFFE;
          else force dut.write_errors_q[1] = 16'hFFFE;
          @(negedge clk);
          if (plan.copy == 0) release dut.write_errors_q[0];
          else release dut.write_errors_q[1];
        end
        for (int e = 0; e < plan.write_errors; e++) begin
          write_job_error      = 1'b1;
          write_job_error_copy = plan.copy[0];
          @(negedge clk);
          write_job_error = 1'b0;
        end
        table_known[plan.copy] = 1'b0;
        // The last write error may come with the done pulse
        write_job_error        = plan.write_errors != 0 && $urandom_range(0, 1) == 1;
        write_job_error_copy   = plan.copy[0];
        if (write_job_error) plan.write_errors++;
        write_job_done      = 1'b1;
        write_job_done_copy = plan.copy[0];
        done_now            = plan;
        @(negedge clk);
        write_job_done  = 1'b0;
        write_job_error = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Plans
  // ==========================================================================

  function automatic hrs_job_t random_job(input int id);
    hrs_job_t job;
    job                = '0;
    job.id             = JOB_ID_W'(id);
    job.cube_base      = $urandom();
    job.chirp_stride   = $urandom();
    job.channel_stride = $urandom();
    job.frame          = $urandom();
    job.profile        = 2'($urandom());
    job.log2n          = 4'($urandom_range(8, 11));
    job.samples        = 12'($urandom_range(1, 2048));
    job.bin_first      = BIN_W'($urandom_range(0, 100));
    job.chirps         = CHIRP_COUNT_W'($urandom_range(1, 4));
    job.log2nd         = 4'd4;
    job.bin_offset     = '0;
    job.rows           = ROW_COUNT_W'($urandom_range(1, 130));
    job.mode           = MODE_PLAIN;
    job.slots          = 4'($urandom());
    job.log2b          = 3'($urandom());
    job.win_bank       = 1'($urandom());
    job.wait_frame     = 1'b0;
    job.irq            = 1'($urandom());
    job.row_base       = $urandom();
    job.row_stride     = $urandom();
    job.power_base     = $urandom();
    job.power_stride   = $urandom();
    return job;
  endfunction

  // A job whose chirps are all used, L = 25 and e = 0, so E_f = 3
  function automatic JobPlan simple_plan(input int id, input logic [31:0] frame,
                                         input bit wait_frame);
    JobPlan plan;
    logic [15:0][31:0] words;
    plan                = new();
    plan.job            = random_job(id);
    plan.job.frame      = frame;
    plan.job.wait_frame = wait_frame;
    plan.causes         = 0;
    plan.grain          = 64;
    plan.slot_chirps    = int'(plan.job.chirps);
    plan.flushed        = 1'b0;
    for (int k = 0; k < int'(plan.job.chirps); k++) begin
      words     = '0;
      words[0]  = frame;
      words[1]  = {8'h00, 4'(plan.job.log2n), 2'b01, 2'(plan.job.profile), 16'(k)};
      words[2]  = {4'h0, 12'd4095, 4'h0, 12'(plan.job.samples)};
      words[3]  = 32'(plan.job.bin_first);
      words[13] = 32'd25;
      plan.words.push_back(words);
      plan.hdr_error.push_back(1'b0);
      plan.used.push_back(1'b1);
      plan.shift.push_back(3);
    end
    plan.frame_exp    = 3;
    plan.missing      = 0;
    plan.all_missing  = 1'b0;
    plan.read_errors  = $urandom_range(0, 2);
    plan.write_errors = $urandom_range(0, 2);
    return plan;
  endfunction

  // Reads the jobs written by job_ref.py
  task automatic load_vectors(output JobPlan plans[$]);
    int fd;
    int got;
    string kind;
    int fields[18];
    logic [31:0] frame;
    logic [MAX_SLOTS-1:0][TX_W-1:0] slot_tx;
    int slot_chirps;
    int chirp;
    int error;
    int used;
    int shift;
    logic [15:0][31:0] words;
    JobPlan plan;

    fd = $fopen({folder, "/jobs.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", folder, "/jobs.txt"});
      return;
    end
    forever begin
      got = $fscanf(fd, "%s", kind);
      if (got != 1 || kind == "E") break;
      if (kind == "J") begin
        got = $fscanf(fd, "%h", frame);
        for (int f = 0; f < 18; f++) got += $fscanf(fd, "%d", fields[f]);
        got += $fscanf(fd, "%h %d", slot_tx, slot_chirps);
        if (got != 21) fail("short job line");
        plan                = new();
        plan.job            = random_job(fields[0]);
        plan.job.frame      = frame;
        plan.job.chirps     = CHIRP_COUNT_W'(fields[1]);
        plan.job.log2nd     = ND_LOG2_W'(fields[2]);
        plan.job.bin_offset = BIN_W'(fields[3]);
        plan.job.rows       = ROW_COUNT_W'(fields[4]);
        plan.job.mode       = hrs_job_mode_e'(fields[5]);
        plan.job.profile    = 2'(fields[6]);
        plan.job.log2n      = 4'(fields[7]);
        plan.job.samples    = 12'(fields[8]);
        plan.job.bin_first  = BIN_W'(fields[9]);
        plan.job.slots      = 4'(fields[10]);
        plan.job.log2b      = 3'(fields[11]);
        plan.job.win_bank   = 1'(fields[12]);
        plan.job.wait_frame = 1'(fields[13]);
        plan.job.irq        = 1'(fields[14]);
        plan.causes         = fields[15];
        plan.grain          = fields[16];
        plan.job.slot_tx    = slot_tx;
        plan.slot_chirps    = slot_chirps;
        plan.flushed        = 1'b0;
        plan.read_errors    = $urandom_range(0, 3);
        plan.write_errors   = $urandom_range(0, 3);
        plans.push_back(plan);
      end else if (kind == "H") begin
        got = $fscanf(fd, "%d %d %d %d", chirp, error, used, shift);
        for (int w = 0; w < 16; w++) got += $fscanf(fd, "%h", words[w]);
        if (got != 20) fail("short header line");
        plan.words.push_back(words);
        plan.hdr_error.push_back(error != 0);
        plan.used.push_back(used != 0);
        plan.shift.push_back(shift);
      end else if (kind == "R") begin
        got = $fscanf(fd, "%d %d %d", plan.frame_exp, plan.missing, used);
        plan.all_missing = used != 0;
      end else begin
        fail({"unknown line ", kind});
        break;
      end
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Range processor strobe
  // ==========================================================================

  // A strobe in cycle t sets LAST_FRAME at the end of cycle t + 3, so a
  // waiting job starts in cycle t + 4 at the earliest
  localparam int START_LATENCY = 4;

  // range_active low in cycle t clears the valid bit at the end of cycle t + 2
  localparam int CLEAR_LATENCY = 3;

  task automatic strobe(input logic [31:0] number);
    range_done_valid  = 1'b1;
    range_done_number = number;
    @(negedge clk);
    range_done_valid = 1'b0;
  endtask

  // Range reset of the given cycles, from the negedge of the current cycle
  task automatic range_reset(input int cycles);
    range_active = 1'b0;
    repeat (cycles) @(negedge clk);
    range_active = 1'b1;
  endtask

  task automatic expect_no_start(input int cycles, input string what);
    int pops;
    pops = pop_cycle.size();
    repeat (cycles) @(negedge clk);
    if (pop_cycle.size() != pops) fail({what, ": a job started"});
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((queue_model.size() != 0 || job_regs_status[0] || fetch_plans.size() != 0 ||
            writer_plans.size() != 0 || fetch_busy) && guard < 200_000) begin
      @(negedge clk);
      guard++;
    end
    repeat (4) @(negedge clk);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_vectors();
    JobPlan plans[$];
    load_vectors(plans);
    if (plans.size() < 20) fail("too few vector jobs");
    foreach (plans[i]) begin
      push_job(plans[i]);
      repeat ($urandom_range(0, 3) == 0 ? $urandom_range(0, 30) : 0) @(negedge clk);
    end
    wait_idle();
  endtask

  // WAIT with the frame completed before and after the push
  task automatic test_start_rule();
    JobPlan plan;
    longint strobe_cycle;
    longint push_cycle;
    int pops;

    if (job_regs_last_valid) fail("LAST_FRAME valid after reset");

    // Completion after the push, one number short first
    plan = simple_plan(16'h300, 32'd1000, 1'b1);
    push_job(plan);
    expect_no_start(20, "WAIT job without a completion");
    strobe(32'd999);
    expect_no_start(10, "WAIT job on an earlier frame");
    if (!job_regs_last_valid || job_regs_last_frame != 32'd999) fail("LAST_FRAME not 999");
    pops = pop_cycle.size();
    strobe_cycle = cycle;
    strobe(32'd1000);
    repeat (START_LATENCY) @(negedge clk);
    if (pop_cycle.size() != pops + 1 || pop_cycle[pops] != strobe_cycle + START_LATENCY)
      fail($sformatf(
           "WAIT job started %0d cycles after the strobe, expected %0d",
           pop_cycle.size() > pops ? pop_cycle[pops] - strobe_cycle : -1,
           START_LATENCY
           ));
    wait_idle();

    // Completion before the push, and a job on an older frame
    strobe(32'd2000);
    repeat (5) @(negedge clk);
    pops = pop_cycle.size();
    push_cycle = cycle;
    push_job(simple_plan(16'h301, 32'd2000, 1'b1));
    @(negedge clk);
    if (pop_cycle.size() != pops + 1 || pop_cycle[pops] != push_cycle + 1)
      fail("WAIT job on a completed frame did not start as it reached the head");
    wait_idle();
    push_job(simple_plan(16'h302, 32'd1500, 1'b1));
    wait_idle();

    // Serial comparison across the wrap at 2^32
    strobe(32'd5);
    push_job(simple_plan(16'h303, 32'hFFFF_FFF0, 1'b1));
    wait_idle();
    push_job(simple_plan(16'h304, 32'h8000_0005, 1'b1));
    expect_no_start(20, "WAIT job 2^31 ahead of LAST_FRAME");
    strobe(32'h8000_0004);
    expect_no_start(10, "WAIT job one ahead of LAST_FRAME");
    strobe(32'h8000_0005);
    wait_idle();
    push_job(simple_plan(16'h305, 32'd6, 1'b1));
    wait_idle();

    // range_active low clears the valid bit a fixed time after its fall
    strobe(32'd3000);
    repeat (START_LATENCY) @(negedge clk);
    if (!job_regs_last_valid || job_regs_last_frame != 32'd3000) fail("LAST_FRAME not 3000");
    range_active = 1'b0;
    repeat (CLEAR_LATENCY - 1) @(negedge clk);
    if (!job_regs_last_valid) fail("LAST_FRAME valid cleared early");
    @(negedge clk);
    if (job_regs_last_valid) fail("range_active low left LAST_FRAME valid");
    repeat (3) @(negedge clk);
    range_active = 1'b1;
    push_job(simple_plan(16'h306, 32'd3000, 1'b1));
    expect_no_start(20, "WAIT job after range_active low");

    // A strobe during a range reset is dropped
    fork
      strobe(32'd3000);
      range_reset(5);
    join
    expect_no_start(10, "WAIT job after a strobe with range_active low");
    if (job_regs_last_valid) fail("strobe with range_active low set LAST_FRAME valid");
    strobe(32'd3000);
    wait_idle();

    // A job without WAIT ignores the valid bit
    range_reset(4);
    push_job(simple_plan(16'h307, 32'd9999, 1'b0));
    wait_idle();
  endtask

  // Strobes in cycles t - 2, t - 1 and t of a fall of range_active in cycle
  // t: the first is taken at the end of t + 1 and can start a waiting job in
  // t + 2, the cycle whose end clears the valid bit; the others are dropped.
  task automatic test_range_fall();
    int pops;
    longint fall_cycle;
    logic [31:0] number;

    for (int offset = 2; offset >= 0; offset--) begin
      number = 32'd4100 - 32'(10 * offset);
      push_job(simple_plan(16'h320 + offset, number, 1'b1));
      expect_no_start(10, "WAIT job before its completion");
      pops = pop_cycle.size();
      if (offset == 0) begin
        // strobe and fall in one cycle
        range_done_valid  = 1'b1;
        range_done_number = number;
      end else begin
        strobe(number);
        repeat (offset - 1) @(negedge clk);
      end
      fall_cycle   = cycle;
      range_active = 1'b0;
      for (int k = 0; k < 4; k++) begin
        @(negedge clk);
        range_done_valid = 1'b0;
        if (job_regs_range_active_s2 != (k < 1))
          fail($sformatf(
               "synchronized range_active %0d in cycle t + %0d of its fall",
               job_regs_range_active_s2,
               k + 1
               ));
        if (offset == 2 && k == 1 && (!job_regs_last_valid || job_regs_last_frame != number))
          fail("strobe two cycles before the fall not taken");
        if (offset != 2 && job_regs_last_frame == number)
          fail($sformatf("strobe %0d cycles before the fall taken", offset));
        if (k >= 2 && job_regs_last_valid) fail("LAST_FRAME valid three cycles after the fall");
      end
      range_active = 1'b1;
      if (offset == 2) begin
        if (pop_cycle.size() != pops + 1 || pop_cycle[pops] != fall_cycle + 2)
          fail("WAIT job did not start in the cycle its valid bit cleared");
        wait_idle();
      end else begin
        expect_no_start(20, "WAIT job on a strobe dropped at a fall of range_active");
        if (job_regs_last_valid) fail("LAST_FRAME valid after a fall of range_active");
        strobe(number);
        wait_idle();
      end
    end
  endtask

  // A range reset asserted inside the setup and hold window of an edge can
  // leave a mixed sample there: the strobe with bits of two numbers (15 and
  // 16 give 31) while range_active still reads high. That sample must be
  // dropped, and no job may start on it.
  task automatic test_range_reset_edge();
    int pops;

    strobe(32'd15);
    repeat (START_LATENCY) @(negedge clk);
    if (!job_regs_last_valid || job_regs_last_frame != 32'd15) fail("LAST_FRAME not 15");
    push_job(simple_plan(16'h308, 32'd20, 1'b1));
    expect_no_start(10, "WAIT job for 20 on LAST_FRAME 15");
    pops              = pop_cycle.size();

    range_done_valid  = 1'b1;
    range_done_number = 32'd31;
    range_active      = 1'b1;
    @(negedge clk);
    range_done_valid  = 1'b0;
    range_done_number = '0;
    range_reset(6);

    repeat (20) @(negedge clk);
    if (pop_cycle.size() != pops)
      fail("WAIT job for 20 started on a sample taken at a range reset");
    if (job_regs_last_valid) fail("LAST_FRAME valid after a range reset");
    if (job_regs_last_frame == 32'd31) fail("LAST_FRAME took the sample of the range reset edge");

    strobe(32'd20);
    wait_idle();
    if (pop_cycle.size() != pops + 1) fail("WAIT job for 20 did not start on its completion");
  endtask

  // A TDM job is decided three cycles after it reaches the head, plain and
  // DDMA jobs at once
  localparam int TDM_DECIDE_CYCLES = 3;

  task automatic test_tdm_timing();
    JobPlan plan;
    longint push_cycle;
    int pops;
    int mode_delay;

    for (int j = 0; j < 4; j++) begin
      plan = simple_plan(16'h700 + j, 32'd0, 1'b0);
      plan.job.log2nd = 4'd4;
      unique case (j)
        0: begin
          plan.job.mode    = MODE_TDM;
          plan.job.slots   = 4'd3;
          plan.job.slot_tx = 48'hFFFF_FFFF_F102;
          plan.job.chirps  = 11'd48;
          plan.slot_chirps = 16;
          plan.grain       = 40;
        end
        1: begin
          // Rejected, M not a multiple of T
          plan.job.mode    = MODE_TDM;
          plan.job.slots   = 4'd5;
          plan.job.slot_tx = 48'h0000_0004_3210;
          plan.job.chirps  = 11'd12;
          plan.causes      = 1 << REJ_CHIRPS;
        end
        2: begin
          plan.job.mode    = MODE_DDMA;
          plan.job.slots   = 4'd2;
          plan.job.log2b   = 3'd2;
          plan.job.slot_tx = 48'h1234_5678_9A01;
          plan.job.chirps  = 11'd16;
          plan.slot_chirps = 16;
        end
        default: begin
          // Rejected at once, MODE = 3
          plan.job.mode = hrs_job_mode_e'(2'd3);
          plan.causes   = 1 << REJ_MODE;
        end
      endcase
      if (plan.causes == 0) begin
        plan.words.delete();
        plan.hdr_error.delete();
        plan.used.delete();
        plan.shift.delete();
        for (int k = 0; k < int'(plan.job.chirps); k++) begin
          plan.words.push_back('0);
          plan.words[k][0]  = plan.job.frame;
          plan.words[k][1]  = {8'h00, 4'(plan.job.log2n), 2'b01, 2'(plan.job.profile), 16'(k)};
          plan.words[k][2]  = {4'h0, 12'd4095, 4'h0, 12'(plan.job.samples)};
          plan.words[k][3]  = 32'(plan.job.bin_first);
          plan.words[k][13] = 32'd25;
          plan.hdr_error.push_back(1'b0);
          plan.used.push_back(1'b1);
          plan.shift.push_back(3);
        end
      end
      mode_delay = plan.job.mode == MODE_TDM ? TDM_DECIDE_CYCLES : 0;
      pops = pop_cycle.size();
      push_cycle = cycle;
      push_job(plan);
      repeat (TDM_DECIDE_CYCLES + 1) @(negedge clk);
      if (pop_cycle.size() != pops + 1 || pop_cycle[pops] != push_cycle + 1 + mode_delay)
        fail($sformatf(
             "job %h of MODE %0d left the head %0d cycles after the push, expected %0d",
             plan.job.id,
             plan.job.mode,
             pop_cycle.size() > pops ? pop_cycle[pops] - push_cycle : -1,
             1 + mode_delay
             ));
      wait_idle();
    end
  endtask

  // Two jobs in flight, and a third one that waits for the first completion
  task automatic test_in_flight();
    JobPlan plan;
    int pops;
    writer_hold = 1'b1;
    pops = pop_cycle.size();
    for (int j = 0; j < 3; j++) begin
      plan = simple_plan(16'h400 + j, 32'd77, 1'b0);
      push_job(plan);
    end
    while (writer_plans.size() < 2) @(negedge clk);
    repeat (30) @(negedge clk);
    if (pop_cycle.size() != pops + 2) fail("a third job started with two in flight");
    if (job_fetch_hdr_valid) fail("a third header pass was requested with two jobs in flight");
    writer_hold = 1'b0;
    wait_idle();
    if (pop_cycle.size() != pops + 3) fail("the third job did not start");
  endtask


  // Error counts saturate at 65,535
  task automatic test_saturation();
    JobPlan plan;
    plan = simple_plan(16'h600, 32'd0, 1'b0);
    plan.saturate = 1'b1;
    plan.read_errors = 3;
    plan.write_errors = 2;
    push_job(plan);
    wait_idle();
  endtask
  // Flush with a start in the cycle of the write, and pushes after it
  task automatic test_flush();
    JobPlan plans[4];
    int pops;
    plans[0] = simple_plan(16'h500, 32'd5000, 1'b1);
    plans[1] = simple_plan(16'h501, 32'd0, 1'b0);
    plans[2] = simple_plan(16'h502, 32'd0, 1'b0);
    plans[1].flushed = 1'b1;
    plans[2].flushed = 1'b1;
    for (int j = 0; j < 3; j++) push_job(plans[j]);
    repeat (5) @(negedge clk);
    if (queue_model.size() != 3) fail("jobs behind a waiting job did not stay queued");
    pops = pop_cycle.size();
    // The strobe starts the head in the cycle of the flush
    strobe(32'd5000);
    repeat (START_LATENCY - 1) @(negedge clk);
    flush_now();
    if (pop_cycle.size() < pops + 1 || pop_id[pops] != 16'h500) fail("head did not start");
    plans[3] = simple_plan(16'h503, 32'd0, 1'b0);
    push_job(plans[3]);
    wait_idle();

    // Flush with nothing in flight: records one per cycle
    for (int j = 0; j < 3; j++) begin
      plans[j] = simple_plan(16'h510 + j, 32'd6000, 1'b1);
      plans[j].flushed = 1'b1;
      push_job(plans[j]);
    end
    repeat (5) @(negedge clk);
    flush_now();
    wait_idle();
  endtask

  // ==========================================================================
  // Completion check
  // ==========================================================================

  task automatic check_completions();
    int done;
    int rejected;
    int flushed;
    int missing;
    int irqs;
    hrs_job_cpl_t want;
    JobPlan plan;
    int n_reject_rec;
    int n_missing_rec;
    int want_missing_rec;

    want_missing_rec = 0;
    if (cpl_seen.size() != expect_order.size())
      fail($sformatf("%0d completions, expected %0d", cpl_seen.size(), expect_order.size()));
    done = 0;
    rejected = 0;
    flushed = 0;
    missing = 0;
    irqs = 0;
    n_reject_rec = 0;
    n_missing_rec = 0;
    if (finish_order.size() != expect_order.size())
      fail($sformatf("%0d jobs finished, expected %0d", finish_order.size(), expect_order.size()));
    foreach (finish_order[i]) begin
      plan = finish_order[i];
      want = '0;
      want.id = plan.job.id;
      want.frame = plan.job.frame;
      if (plan.causes != 0) begin
        want.status = JOB_REJECTED;
        want.reject_cause = JOB_REJ_W'(plan.causes);
        rejected++;
      end else if (plan.flushed) begin
        want.status = JOB_FLUSHED;
        flushed++;
      end else begin
        want.status = JOB_DONE;
        want.rows = plan.job.rows;
        want.missing = 16'(plan.missing);
        want.read_errors = plan.saturate ? 16'hFFFF : 16'(plan.read_errors);
        want.write_errors = plan.saturate ? 16'hFFFF : 16'(plan.write_errors);
        done++;
        missing += plan.missing;
        if (plan.job.irq) irqs++;
      end
      if (i < cpl_seen.size()) begin
        if (cpl_cycle[i] != finish_cycle[i] + 1)
          fail($sformatf(
               "completion %0d pushed %0d cycles after its job finished",
               i,
               cpl_cycle[i] - finish_cycle[i]
               ));
        if (cpl_seen[i] != want)
          fail($sformatf("completion %0d: %p, expected %p", i, cpl_seen[i], want));
        if (cpl_irq[i] != (want.status == JOB_DONE && plan.job.irq))
          fail($sformatf("completion %0d: JOB_DONE %0d", i, cpl_irq[i]));
      end
      // Its error records, once each
      foreach (err_seen[e]) begin
        if (err_seen[e].job == plan.job.id && err_seen[e].code == FERR_REJECT) begin
          n_reject_rec++;
          if (plan.causes == 0 || err_seen[e].detail != 32'(plan.causes))
            fail($sformatf("job %h: REJECT record %h", plan.job.id, err_seen[e].detail));
        end
        if (err_seen[e].job == plan.job.id && err_seen[e].code == FERR_MISSING) begin
          n_missing_rec++;
          if (plan.causes != 0 || plan.flushed || err_seen[e].detail != 32'(plan.missing))
            fail($sformatf("job %h: MISSING record %h", plan.job.id, err_seen[e].detail));
        end
      end
    end
    if (count_done != done || count_rejected != rejected || count_flushed != flushed ||
        count_missing != missing)
      fail($sformatf(
           "counts %0d %0d %0d %0d, expected %0d %0d %0d %0d",
           count_done,
           count_rejected,
           count_flushed,
           count_missing,
           done,
           rejected,
           flushed,
           missing
           ));
    if (n_reject_rec != rejected)
      fail($sformatf("%0d REJECT records for %0d", n_reject_rec, rejected));
    if (err_seen.size() != n_reject_rec + n_missing_rec) fail("error records of unknown jobs");
    foreach (expect_order[i]) begin
      if (expect_order[i].causes == 0 && !expect_order[i].flushed && expect_order[i].missing != 0)
        want_missing_rec++;
    end
    if (n_missing_rec != want_missing_rec)
      fail($sformatf("%0d MISSING records, expected %0d", n_missing_rec, want_missing_rec));
    // Flushed records leave one per cycle once they are at the front
    for (int i = 1; i < cpl_seen.size(); i++) begin
      if (cpl_seen[i].status == JOB_FLUSHED && cpl_seen[i-1].status != JOB_DONE &&
          cpl_cycle[i] != cpl_cycle[i-1] + 1)
        fail($sformatf("flushed completion %0d not in the cycle after the previous one", i));
    end
    $display("%0d completions checked (%0d done, %0d rejected, %0d flushed), %0d turn lookups",
             cpl_seen.size(), done, rejected, flushed, turn_checks);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", folder)) folder = ".";
    void'($urandom(seed));
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    range_done_valid  = 1'b0;
    range_done_number = '0;
    range_active      = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The synchronized range_active is low for the first two cycles
    repeat (2) begin
      if (job_regs_range_active_s2) fail("synchronized range_active high just after reset");
      @(negedge clk);
    end
    if (!job_regs_range_active_s2) fail("synchronized range_active low two cycles after reset");

    test_start_rule();
    test_range_fall();
    test_range_reset_edge();
    test_tdm_timing();
    test_in_flight();
    test_flush();
    test_saturation();
    test_vectors();
    check_completions();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
