// ----------------------------------------------------------------------------
// tb_cube_write.sv : cube writer against a stalling AXI write memory
// ----------------------------------------------------------------------------

module tb_cube_write
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int WATCHDOG   = 2_000_000
);

  localparam int MAX_JOBS = 16;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  hrs_job_run_t       [     JOB_COPIES-1:0] job_run;
  logic                                     cell_write_valid;
  logic               [  FP_AXI_DATA_W-1:0] cell_write_data;
  hrs_write_tag_t                           cell_write_tag;
  logic                                     write_cell_ready;
  logic                                     write_job_done;
  logic                                     write_job_done_copy;
  logic                                     write_job_error;
  logic                                     write_job_error_copy;
  logic                                     write_regs_err_valid;
  hrs_frame_err_rec_t                       write_regs_err;
  logic                                     write_regs_bresp;
  logic               [    FP_AXI_ID_W-1:0] m_axi_awid;
  logic               [  FP_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic               [                7:0] m_axi_awlen;
  logic               [                2:0] m_axi_awsize;
  logic               [                1:0] m_axi_awburst;
  logic               [                3:0] m_axi_awcache;
  logic               [                2:0] m_axi_awprot;
  logic                                     m_axi_awvalid;
  logic                                     m_axi_awready;
  logic               [  FP_AXI_DATA_W-1:0] m_axi_wdata;
  logic               [FP_AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                                     m_axi_wlast;
  logic                                     m_axi_wvalid;
  logic                                     m_axi_wready;
  logic               [    FP_AXI_ID_W-1:0] m_axi_bid;
  logic               [                1:0] m_axi_bresp;
  logic                                     m_axi_bvalid;
  logic                                     m_axi_bready;

  hrs_cube_write dut (
      .clk                 (clk),
      .rst_n               (rst_n),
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

  // ==========================================================================
  // Settings and bookkeeping
  // ==========================================================================

  int unsigned seed;
  int errors = 0;
  int aw_stall;
  int w_stall;
  int b_stall;
  int in_stall;
  int min_in_rate;  // percent of cycles with a beat taken while the jobs stream
  int cycle = 0;
  string dir;

  task automatic fail(input string message);
    errors++;
    if (errors < 20) begin
      $error("%s", message);
    end
  endtask

  // Beat data: word j of the beat with stream number s
  function automatic logic [FP_AXI_DATA_W-1:0] beat_data(input int unsigned s);
    logic [FP_AXI_DATA_W-1:0] data;
    for (int j = 0; j < 8; j++) begin
      data[32*j+:32] = (s * 32'h9E37_79B1) ^ (32'(j) * 32'h85EB_CA77) ^ 32'h0F0F_0000;
    end
    return data;
  endfunction

  // ==========================================================================
  // Case file and expected traffic
  // ==========================================================================

  typedef struct {
    int          copy;
    int          id;
    logic [31:0] row_base;
    logic [31:0] row_stride;
    logic [31:0] power_base;
    logic [31:0] power_stride;
    int          rows;
    int          nd;
  } job_t;

  job_t jobs[MAX_JOBS];
  int n_jobs;
  int channels;
  logic [31:0] err_lo;
  logic [31:0] err_hi;
  logic [31:0] exp_aw_addr[$];
  int exp_aw_len[$];
  int exp_aw_job[$];
  int job_last_burst[MAX_JOBS];
  logic [31:0] exp_mem_addr[$];
  int unsigned exp_mem_seq[$];
  int exp_err_id[$];
  logic [31:0] exp_err_addr[$];

  task automatic read_case();
    int fd;
    int unsigned v[8];
    fd = $fopen({dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "no case file in %s", dir);
    void'($fscanf(fd, "%d %d %d %d", channels, err_lo, err_hi, n_jobs));
    if (channels != N_CHANNELS) $fatal(1, "case is for %0d channels", channels);
    for (int j = 0; j < n_jobs; j++) begin
      void'($fscanf(fd, "%d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7]));
      jobs[j].copy         = v[0];
      jobs[j].id           = v[1];
      jobs[j].row_base     = v[2];
      jobs[j].row_stride   = v[3];
      jobs[j].power_base   = v[4];
      jobs[j].power_stride = v[5];
      jobs[j].rows         = v[6];
      jobs[j].nd           = v[7];
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_aw.txt"}, "r");
    while ($fscanf(
        fd, "%d %d %d", v[0], v[1], v[2]
    ) == 3) begin
      exp_aw_addr.push_back(v[0]);
      exp_aw_len.push_back(v[1]);
      exp_aw_job.push_back(v[2]);
      job_last_burst[v[2]] = exp_aw_addr.size() - 1;
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_mem.txt"}, "r");
    while ($fscanf(
        fd, "%d %d", v[0], v[1]
    ) == 2) begin
      exp_mem_addr.push_back(v[0]);
      exp_mem_seq.push_back(v[1]);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_err.txt"}, "r");
    while ($fscanf(
        fd, "%d %d", v[0], v[1]
    ) == 2) begin
      exp_err_id.push_back(v[0]);
      exp_err_addr.push_back(v[1]);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Cell buffer stand-in
  // ==========================================================================

  int jobs_done = 0;
  int stream_first = -1;
  int stream_last = -1;
  int beats_sent = 0;

  // Handshakes are counted on the rising edge, and the stand-in waits for
  // the count on the falling edge
  int beats_taken = 0;

  always @(posedge clk) begin
    if (rst_n && cell_write_valid && write_cell_ready) begin
      beats_taken <= beats_taken + 1;
      if (stream_first < 0) begin
        stream_first <= cycle;
      end
      stream_last <= cycle;
    end
  end

  task automatic send_beat(input hrs_write_kind_e kind, input int copy, input int row,
                           input bit region_last, input bit job_last);
    while (($urandom % 100) < in_stall) begin
      cell_write_valid = 1'b0;
      cell_write_data  = {8{$urandom}};
      cell_write_tag   = hrs_write_tag_t'($urandom);
      @(negedge clk);
    end
    cell_write_valid           = 1'b1;
    cell_write_data            = beat_data(beats_sent);
    cell_write_tag.kind        = kind;
    cell_write_tag.copy        = COPY_W'(copy);
    cell_write_tag.row         = ROW_W'(row);
    cell_write_tag.region_last = region_last;
    cell_write_tag.job_last    = job_last;
    beats_sent++;
    @(negedge clk);
    while (beats_taken != beats_sent) @(negedge clk);
    cell_write_valid = 1'b0;
  endtask

  task automatic run_jobs();
    for (int j = 0; j < n_jobs; j++) begin
      hrs_job_run_t run;
      int cells;
      int powers;
      // A copy is taken again once the job before last is done
      if (j >= 2) begin
        while (jobs_done < j - 1) @(negedge clk);
      end
      run = hrs_job_run_t'({12{$urandom}});
      run.id = JOB_ID_W'(jobs[j].id);
      run.row_base = jobs[j].row_base;
      run.row_stride = jobs[j].row_stride;
      run.power_base = jobs[j].power_base;
      run.power_stride = jobs[j].power_stride;
      job_run[jobs[j].copy] = run;
      cells = N_CHANNELS * jobs[j].nd / 4;
      powers = jobs[j].nd / 8;
      for (int r = 0; r < jobs[j].rows; r++) begin
        send_beat(WRITE_HEADER, jobs[j].copy, r, 1'b0, 1'b0);
        for (int b = 0; b < cells; b++) begin
          send_beat(WRITE_CELLS, jobs[j].copy, r, b == cells - 1, 1'b0);
        end
        for (int b = 0; b < powers; b++) begin
          send_beat(WRITE_POWER, jobs[j].copy, r, b == powers - 1,
                    b == powers - 1 && r == jobs[j].rows - 1);
        end
      end
    end
  endtask

  // ==========================================================================
  // AXI write memory
  // ==========================================================================

  typedef struct {
    logic [31:0] addr;
    int          len;
  } burst_t;

  logic [FP_AXI_DATA_W-1:0] memory[logic [31:0]];
  burst_t aw_queue[$];
  logic [FP_AXI_DATA_W-1:0] w_beats[$];
  int w_bursts = 0;
  int b_due[$];
  logic [1:0] b_resp[$];
  int aw_count = 0;
  int b_count = 0;

  function automatic bit write_error(input logic [31:0] addr);
    return addr >= err_lo && addr < err_hi;
  endfunction

  // A burst lands once its address and its last beat are both in
  task automatic commit_writes();
    while (aw_queue.size() != 0 && w_bursts != 0) begin
      burst_t b;
      bit bad;
      b = aw_queue.pop_front();
      w_bursts--;
      bad = 1'b0;
      for (int i = 0; i <= b.len; i++) begin
        logic [31:0] addr;
        addr = b.addr + 32'(32 * i);
        memory[addr] = w_beats.pop_front();
        bad |= write_error(addr);
      end
      b_due.push_back(cycle + $urandom_range(1, 30));
      b_resp.push_back(bad ? 2'b10 : 2'b00);
    end
  endtask

  always @(negedge clk) begin
    m_axi_awready <= ($urandom % 100) >= aw_stall;
    m_axi_wready  <= ($urandom % 100) >= w_stall;
    m_axi_bid     <= 4'($urandom);
    if (b_due.size() != 0 && b_due[0] <= cycle && ($urandom % 100) >= b_stall) begin
      m_axi_bvalid <= 1'b1;
      m_axi_bresp  <= b_resp[0];
    end else begin
      m_axi_bvalid <= 1'b0;
      m_axi_bresp  <= 2'($urandom);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
    end
    if (m_axi_awvalid && m_axi_awready) begin
      burst_t b;
      if (aw_count >= exp_aw_addr.size()) begin
        fail($sformatf(
             "burst %0d at %h beyond the %0d expected", aw_count, m_axi_awaddr, exp_aw_addr.size()
             ));
      end else if (m_axi_awaddr != exp_aw_addr[aw_count] ||
                   int'(m_axi_awlen) != exp_aw_len[aw_count]) begin
        fail($sformatf(
             "burst %0d at %h len %0d, expected %h len %0d",
             aw_count,
             m_axi_awaddr,
             m_axi_awlen,
             exp_aw_addr[aw_count],
             exp_aw_len[aw_count]
             ));
      end
      if (m_axi_awid != '0 || m_axi_awsize != 3'd5 || m_axi_awburst != 2'd1 ||
          m_axi_awcache != '0 || m_axi_awprot != '0) begin
        fail($sformatf(
             "burst %0d with id %0d size %0d burst %0d cache %0d prot %0d",
             aw_count,
             m_axi_awid,
             m_axi_awsize,
             m_axi_awburst,
             m_axi_awcache,
             m_axi_awprot
             ));
      end
      b.addr = m_axi_awaddr;
      b.len  = int'(m_axi_awlen);
      aw_queue.push_back(b);
      aw_count++;
    end
    if (m_axi_wvalid && m_axi_wready) begin
      if (m_axi_wstrb != '1) begin
        fail("write strobes not all set");
      end
      w_beats.push_back(m_axi_wdata);
      if (m_axi_wlast) begin
        w_bursts++;
      end
    end
    if (m_axi_bvalid && m_axi_bready) begin
      void'(b_due.pop_front());
      void'(b_resp.pop_front());
      b_count++;
    end
    commit_writes();
    // BREADY rises on the first clock edge after reset
    if (rst_n && cycle > 0 && !m_axi_bready) begin
      fail("bready low outside reset");
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int err_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (write_job_done) begin
        if (jobs_done >= n_jobs) begin
          fail("job done beyond the jobs");
        end else begin
          if (int'(write_job_done_copy) != jobs[jobs_done].copy) begin
            fail($sformatf(
                 "job %0d done on copy %0d, expected %0d",
                 jobs_done,
                 write_job_done_copy,
                 jobs[jobs_done].copy
                 ));
          end
          // The pulse follows the response of the job's last burst
          if (b_count < job_last_burst[jobs_done] + 1 || b_count > job_last_burst[jobs_done] + 2)
          begin
            fail($sformatf(
                 "job %0d done after %0d responses, its last burst is %0d",
                 jobs_done,
                 b_count,
                 job_last_burst[jobs_done]
                 ));
          end
        end
        jobs_done++;
      end
      if (write_regs_err_valid) begin
        if (err_count >= exp_err_id.size()) begin
          fail($sformatf("error record at %h beyond those expected", write_regs_err.detail));
        end else if (write_regs_err.code != FERR_BRESP ||
                     int'(write_regs_err.job) != exp_err_id[err_count] ||
                     write_regs_err.detail != exp_err_addr[err_count]) begin
          fail($sformatf(
               "error record %0d: code %0d job %0d at %h, expected job %0d at %h",
               err_count,
               write_regs_err.code,
               write_regs_err.job,
               write_regs_err.detail,
               exp_err_id[err_count],
               exp_err_addr[err_count]
               ));
        end else begin
          for (int j = 0; j < n_jobs; j++) begin
            if (jobs[j].id == exp_err_id[err_count] && int'(write_job_error_copy) != jobs[j].copy)
            begin
              fail($sformatf("error record %0d on copy %0d", err_count, write_job_error_copy));
            end
          end
        end
        err_count++;
      end
      if (write_regs_bresp != write_regs_err_valid || write_job_error != write_regs_err_valid) begin
        fail("bresp count, write error and error record apart");
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("aw_stall=%d", aw_stall)) aw_stall = 30;
    if (!$value$plusargs("w_stall=%d", w_stall)) w_stall = 30;
    if (!$value$plusargs("b_stall=%d", b_stall)) b_stall = 30;
    if (!$value$plusargs("in_stall=%d", in_stall)) in_stall = 20;
    if (!$value$plusargs("min_in_rate=%d", min_in_rate)) min_in_rate = 0;
    read_case();

    job_run          = '0;
    cell_write_valid = 1'b0;
    cell_write_data  = '0;
    cell_write_tag   = '0;
    m_axi_awready    = 1'b0;
    m_axi_wready     = 1'b0;
    m_axi_bvalid     = 1'b0;
    m_axi_bresp      = '0;
    m_axi_bid        = '0;
    rst_n            = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (m_axi_awvalid || m_axi_wvalid || m_axi_bready) fail("AW, W valid or B ready in reset");
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    run_jobs();
    while (jobs_done < n_jobs) @(negedge clk);
    repeat (50) @(negedge clk);

    if (aw_count != exp_aw_addr.size())
      fail($sformatf("%0d bursts, expected %0d", aw_count, exp_aw_addr.size()));
    if (err_count != exp_err_id.size())
      fail($sformatf("%0d error records, expected %0d", err_count, exp_err_id.size()));
    if (memory.size() != exp_mem_addr.size()) begin
      fail($sformatf("%0d beats in memory, expected %0d", memory.size(), exp_mem_addr.size()));
    end
    for (int i = 0; i < exp_mem_addr.size(); i++) begin
      if (!memory.exists(exp_mem_addr[i])) begin
        fail($sformatf("no beat written at %h", exp_mem_addr[i]));
      end else if (memory[exp_mem_addr[i]] != beat_data(exp_mem_seq[i])) begin
        fail($sformatf("beat at %h is not stream beat %0d", exp_mem_addr[i], exp_mem_seq[i]));
      end
    end
    if (min_in_rate != 0) begin
      int span;
      span = stream_last - stream_first + 1;
      if (beats_sent * 100 < min_in_rate * span) begin
        fail($sformatf("%0d beats taken in %0d cycles, below %0d%%", beats_sent, span, min_in_rate
             ));
      end
      $display("%0d beats taken in %0d cycles", beats_sent, span);
    end
    $display("%0d bursts, %0d beats, %0d error records, %0d jobs", aw_count, beats_sent, err_count,
             jobs_done);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    if ($test$plusargs("debug")) begin
      forever begin
        repeat (2000) @(posedge clk);
        $display(
            "cycle %0d: %0d beats sent, %0d taken, %0d bursts, %0d responses, %0d jobs done %b %b %b %b",
            cycle, beats_sent, beats_taken, aw_count, b_count, jobs_done, cell_write_valid,
            write_cell_ready, dut.beat_full, dut.burst_almost_full);
      end
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
