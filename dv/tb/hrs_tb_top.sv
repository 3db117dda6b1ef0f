// ----------------------------------------------------------------------------
// hrs_tb_top.sv : top-level testbench of the range processor
// ----------------------------------------------------------------------------

module hrs_tb_top
  import hrs_pkg::*;
  import hrs_tb_pkg::*;
#(
`ifdef HRS_SMALL
    parameter bit SMALL = 1'b1
`else
    parameter bit SMALL = 1'b0
`endif
);

  timeunit 1ns;
  timeprecision 100fs;

  // ==========================================================================
  // Build
  // ==========================================================================

  localparam int    N_CHANNELS = SMALL ? 4 : 16;
  localparam int    N_STREAMS  = SMALL ? 1 : 4;
  localparam int    N_LANES    = SMALL ? 1 : 2;
  localparam int    LOG2_NMAX  = SMALL ? 10 : 11;
  localparam string BUILD_NAME = SMALL ? "small" : "large";

  localparam realtime HALF_PERIOD    = 1.5625ns;
  localparam int      INITIAL_RESET  = 16;
  localparam int      DEFAULT_DRAIN  = 200;
  localparam string   NAME           = "testbench";

  // ==========================================================================
  // Clock and cycle count
  // ==========================================================================

  // The count moves on the falling edge, so every process woken by a rising
  // edge reads the number of that edge. Edge 0 is the first with rst_n high.
  logic clk = 1'b0;
  int   cycle = -INITIAL_RESET;

  initial begin
    forever begin
      #(HALF_PERIOD) clk = 1'b1;
      #(HALF_PERIOD);
      clk   = 1'b0;
      cycle = cycle + 1;
    end
  end

  // ==========================================================================
  // Case parameters
  // ==========================================================================

  // A reset marked bvalid waits from its cycle for the first cycle after one
  // with m_axi_bvalid high, and fails the run when none comes in time.
  localparam int BVALID_WAIT_LIMIT = 20000;

  longint max_cycles;
  int     drain_cycles;
  int     reset_start   [$];
  int     reset_length  [$];
  bit     reset_placed  [$];

  initial begin
    int    fd;
    int    line_number;
    int    start_value;
    int    length_value;
    int    fields;
    string line;
    string build;
    string trigger;

    max_cycles = param_value("max_cycles", 0, 1'b1, NAME);
    build      = param_word("build", NAME);
    if (build != "" && build != BUILD_NAME)
      tb_error(NAME, $sformatf("case is for the %s build, testbench has the %s build", build,
                               BUILD_NAME));
    if (param_value("n_streams", N_STREAMS, 1'b1, NAME) != N_STREAMS)
      tb_error(NAME, $sformatf("case has n_streams %0d, build has %0d",
                               param_value("n_streams", N_STREAMS, 1'b0, NAME), N_STREAMS));
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = DEFAULT_DRAIN;

    fd          = open_case_file("resets.txt", 1'b1, NAME);
    line_number = 0;
    if (fd != 0) begin
      while ($fgets(line, fd) > 0) begin
        line_number++;
        if (skip_line(line)) continue;
        trigger = "";
        fields  = count_words(line);
        if (fields == 3) fields = $sscanf(line, "%d %d %s", start_value, length_value, trigger);
        else if (fields == 2) fields = $sscanf(line, "%d %d", start_value, length_value) + 1;
        else fields = 0;
        if (fields != 3 || start_value < 1 || length_value < 1 ||
            (trigger != "" && trigger != "bvalid")) begin
          tb_error(NAME, $sformatf("resets.txt line %0d cannot be parsed: %s", line_number,
                                   trim(line)));
          continue;
        end
        reset_start.push_back(start_value);
        reset_length.push_back(length_value);
        reset_placed.push_back(trigger != "bvalid");
      end
      $fclose(fd);
    end
    tb_note(NAME, $sformatf("%s build, case %s, cycle limit %0d, %0d resets", BUILD_NAME,
                            case_dir(), max_cycles, reset_start.size()));
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n = 1'b1;

  function automatic bit reset_due(int at_cycle);
    if (at_cycle < 0) return 1'b1;
    foreach (reset_start[i])
      if (reset_placed[i] && at_cycle >= reset_start[i] &&
          at_cycle < reset_start[i] + reset_length[i])
        return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Block under test
  // ==========================================================================

  logic [N_STREAMS-1:0]                  s_axis_tvalid;
  logic [N_STREAMS-1:0]                  s_axis_tready;
  logic [N_STREAMS-1:0][AXIS_DATA_W-1:0] s_axis_tdata;
  logic [N_STREAMS-1:0]                  s_axis_tlast;
  logic                                  seq_frame_pulse;
  logic                                  seq_chirp_pulse;
  logic [PROFILE_W-1:0]                  seq_profile;
  logic                                  apb_psel;
  logic                                  apb_penable;
  logic                                  apb_pwrite;
  logic [APB_ADDR_W-1:0]                 apb_paddr;
  logic [APB_DATA_W-1:0]                 apb_pwdata;
  logic [3:0]                            apb_pstrb;
  logic [2:0]                            apb_pprot;
  logic [APB_DATA_W-1:0]                 apb_prdata;
  logic                                  apb_pready;
  logic                                  apb_pslverr;
  logic [AXI_ID_W-1:0]                   m_axi_awid;
  logic [AXI_ADDR_W-1:0]                 m_axi_awaddr;
  logic [7:0]                            m_axi_awlen;
  logic [2:0]                            m_axi_awsize;
  logic [1:0]                            m_axi_awburst;
  logic [3:0]                            m_axi_awcache;
  logic [2:0]                            m_axi_awprot;
  logic                                  m_axi_awvalid;
  logic                                  m_axi_awready;
  logic [AXI_DATA_W-1:0]                 m_axi_wdata;
  logic [AXI_STRB_W-1:0]                 m_axi_wstrb;
  logic                                  m_axi_wlast;
  logic                                  m_axi_wvalid;
  logic                                  m_axi_wready;
  logic [AXI_ID_W-1:0]                   m_axi_bid;
  logic [1:0]                            m_axi_bresp;
  logic                                  m_axi_bvalid;
  logic                                  m_axi_bready;
  logic                                  irq;
  logic                                  frame_done_valid;
  logic [31:0]                           frame_done_number;
  logic                                  active;

  // Called on the edge before at_cycle, where m_axi_bvalid still holds the
  // value sampled on that edge
  function automatic void place_triggered(int at_cycle);
    foreach (reset_start[i]) begin
      if (reset_placed[i] || at_cycle < reset_start[i]) continue;
      if (m_axi_bvalid === 1'b1) begin
        reset_start[i]  = at_cycle;
        reset_placed[i] = 1'b1;
        tb_note(NAME, $sformatf("reset %0d placed in cycle %0d, after bvalid", i, at_cycle));
      end else if (at_cycle >= reset_start[i] + BVALID_WAIT_LIMIT) begin
        tb_error(NAME, $sformatf("reset %0d saw no bvalid in %0d cycles", i,
                                 BVALID_WAIT_LIMIT));
        reset_start[i]  = at_cycle;
        reset_placed[i] = 1'b1;
      end
    end
  endfunction

  // rst_n falls before the first edge, so the block sees an asynchronous
  // reset from the start. Later it moves just after an edge, so a reset of
  // cycle c is low at edge c.
  initial begin
    #(HALF_PERIOD / 2) rst_n = 1'b0;
    forever begin
      @(posedge clk);
      place_triggered(cycle + 1);
      rst_n <= !reset_due(cycle + 1);
    end
  end

  hrs_top #(
      .N_CHANNELS(N_CHANNELS),
      .N_STREAMS (N_STREAMS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tlast     (s_axis_tlast),
      .seq_frame_pulse  (seq_frame_pulse),
      .seq_chirp_pulse  (seq_chirp_pulse),
      .seq_profile      (seq_profile),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .irq              (irq),
      .frame_done_valid (frame_done_valid),
      .frame_done_number(frame_done_number),
      .active           (active)
  );

  hrs_port_checker #(
      .N_STREAMS(N_STREAMS)
  ) u_port_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tready(s_axis_tready),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_bready (m_axi_bready),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .irq          (irq)
  );

  // ==========================================================================
  // Bus models
  // ==========================================================================

  logic [N_STREAMS-1:0] stream_done;
  int unsigned          input_wait [N_STREAMS];
  int unsigned          beats_sent [N_STREAMS];
  logic                 sequencer_done;
  logic                 program_done;
  logic                 memory_idle;
  int unsigned          axi_protocol_errors;
  int unsigned          bursts_done;
  logic                 end_of_test = 1'b0;

  for (genvar stream = 0; stream < N_STREAMS; stream++) begin : g_stream
    hrs_axis_bfm #(
        .STREAM(stream)
    ) u_axis_bfm (
        .clk       (clk),
        .rst_n     (rst_n),
        .cycle     (cycle),
        .tvalid    (s_axis_tvalid[stream]),
        .tready    (s_axis_tready[stream]),
        .tdata     (s_axis_tdata[stream]),
        .tlast     (s_axis_tlast[stream]),
        .done      (stream_done[stream]),
        .input_wait(input_wait[stream]),
        .beats_sent(beats_sent[stream])
    );
  end

  hrs_seq_bfm u_seq_bfm (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .seq_frame_pulse(seq_frame_pulse),
      .seq_chirp_pulse(seq_chirp_pulse),
      .seq_profile    (seq_profile),
      .done           (sequencer_done)
  );

  hrs_apb_bfm u_apb_bfm (
      .clk        (clk),
      .rst_n      (rst_n),
      .cycle      (cycle),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .done       (program_done)
  );

  hrs_axi_mem u_axi_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .idle           (memory_idle),
      .protocol_errors(axi_protocol_errors),
      .bursts_done    (bursts_done),
      .end_of_test    (end_of_test)
  );

  // ==========================================================================
  // Interrupt time
  // ==========================================================================

  int unsigned irq_cycles = 0;

  always @(posedge clk) if (cycle >= 0 && irq === 1'b1) irq_cycles++;

  // ==========================================================================
  // Frame completions and reset state
  // ==========================================================================

  // Every completion strobe in order, with the number of resets before it,
  // judged against the model's completions
  int unsigned frame_done_numbers    [$];
  int          frame_done_generations[$];
  int          generation = -1;

  always @(negedge rst_n) generation++;

  // The first edge is not judged, because flops behind a synchronizer that
  // starts low keep their start values until it
  always @(posedge clk) begin
    if (cycle > -INITIAL_RESET) begin
      if (frame_done_valid === 1'b1 && active === 1'b1) begin
        frame_done_numbers.push_back(frame_done_number);
        frame_done_generations.push_back(generation);
      end else if (frame_done_valid !== 1'b0) begin
        tb_error(NAME, $sformatf("frame_done_valid is %b in cycle %0d with active %b",
                                 frame_done_valid, cycle, active));
      end
    end
  end

  // The block leaves reset on the second rising edge that samples rst_n
  // high, and active falls with rst_n without waiting for an edge
  int edges_out_of_reset = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) edges_out_of_reset = 0;
    else if (edges_out_of_reset < 2) edges_out_of_reset++;
  end

  always @(negedge clk) begin
    active_a :
    assert (active === (rst_n === 1'b1 && edges_out_of_reset == 2))
    else
      tb_error(NAME, $sformatf("active is %b in cycle %0d, rst_n %b, %0d edges out of reset",
                               active, cycle, rst_n, edges_out_of_reset));
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  function automatic void write_stats();
    int fd;
    fd = open_run_file("stats.txt", NAME);
    if (fd == 0) return;
    $fdisplay(fd, "cycles %0d", cycle);
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      $fdisplay(fd, "input_wait_%0d %0d", stream, input_wait[stream]);
      $fdisplay(fd, "beats_sent_%0d %0d", stream, beats_sent[stream]);
    end
    foreach (reset_start[i]) $fdisplay(fd, "reset_%0d %0d", i, reset_start[i]);
    $fdisplay(fd, "axi_protocol_errors %0d", axi_protocol_errors);
    $fdisplay(fd, "irq_cycles %0d", irq_cycles);
    $fclose(fd);
  endfunction

  function automatic string pending();
    string text;
    text = "";
    for (int stream = 0; stream < N_STREAMS; stream++)
      if (!stream_done[stream]) text = {text, $sformatf("stream %0d, ", stream)};
    if (!sequencer_done) text = {text, "pulses, "};
    if (!program_done) text = {text, "host program, "};
    if (!memory_idle || m_axi_awvalid || m_axi_wvalid) text = {text, "memory writes, "};
    if (text == "") return "drain";
    return text.substr(0, text.len() - 3);
  endfunction

  function automatic void write_frame_done();
    int fd;
    fd = open_run_file("frame_done.txt", NAME);
    if (fd == 0) return;
    foreach (frame_done_numbers[i])
      $fdisplay(fd, "%0d %0d", frame_done_numbers[i], frame_done_generations[i]);
    $fclose(fd);
  endfunction

  task automatic finish_test(string reason);
    write_stats();
    write_frame_done();
    $fflush();
    if (reason == "" && error_count == 0) begin
      $display("TEST PASSED (cycle %0d, %0d bursts written)", cycle, bursts_done);
      $finish;
    end else begin
      if (reason == "") reason = $sformatf("%0d errors, first: %s", error_count, first_error);
      $display("TEST FAILED: %s", reason);
      $fatal(1, "%s", reason);
    end
  endtask

  // The first error ends the run, so the log stops near the cause, unless
  // +keep_going asks for the whole run (it still fails at the end).
  bit keep_going;

  initial keep_going = $test$plusargs("keep_going");

  always @(posedge clk) if (error_count != 0 && !keep_going) finish_test("");

  always @(posedge clk)
    if (max_cycles > 0 && cycle > max_cycles)
      finish_test($sformatf("watchdog, cycle %0d passed max_cycles %0d (waiting for %s)", cycle,
                            max_cycles, pending()));

  // ==========================================================================
  // End of test
  // ==========================================================================

  // Every model is done and the program has reached END, then the memory
  // side must stay idle for the drain.
  initial begin
    int idle_cycles;
    do @(posedge clk); while (!(stream_done == '1 && sequencer_done && program_done));
    tb_note(NAME, $sformatf("stimulus done at cycle %0d, draining", cycle));
    idle_cycles = 0;
    while (idle_cycles < drain_cycles) begin
      @(posedge clk);
      if (memory_idle && !m_axi_awvalid && !m_axi_wvalid) idle_cycles++;
      else idle_cycles = 0;
    end
    end_of_test = 1'b1;
    @(posedge clk);
    finish_test("");
  end

endmodule
