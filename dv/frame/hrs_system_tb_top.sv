// ----------------------------------------------------------------------------
// hrs_system_tb_top.sv : range and frame processors on one memory
// ----------------------------------------------------------------------------

module hrs_system_tb_top
  import hrs_pkg::*;
  import hrs_tb_pkg::*;
  import hrs_frame_tb_pkg::*;
#(
`ifdef HRS_SMALL
    parameter bit SMALL = 1'b1
`else
    parameter bit SMALL = 1'b0
`endif
);

  timeunit 1ns; timeprecision 100fs;

  // ==========================================================================
  // Build
  // ==========================================================================

  localparam int N_CHANNELS = SMALL ? 4 : 16;
  localparam int N_STREAMS = SMALL ? 1 : 4;
  localparam int N_LANES = SMALL ? 1 : 2;
  localparam int LOG2_NMAX = SMALL ? 10 : 11;
  localparam string BUILD_NAME = SMALL ? "small" : "large";

  localparam realtime PERIOD = 3.125ns;
  localparam int INITIAL_RESET = 16;
  localparam string NAME = "system testbench";

  // Write ports of the memory
  localparam int FRAME_PORT = 0;
  localparam int RANGE_PORT = 1;

  // ==========================================================================
  // Clock and cycle count
  // ==========================================================================

  // The count moves on the falling edge, so every process woken by a rising
  // edge reads the number of that edge. Edge 0 is the first out of reset.
  logic clk = 1'b0;
  int   cycle = -INITIAL_RESET;

  initial begin
    forever begin
      #(PERIOD / 2) clk = 1'b1;
      #(PERIOD / 2);
      clk   = 1'b0;
      cycle = cycle + 1;
    end
  end

  // ==========================================================================
  // Range processor resets
  // ==========================================================================

  // resets.txt of the range case: START LENGTH [bvalid | done FRAME OFFSET].
  // A reset marked bvalid waits from START for the first cycle after one with
  // the range processor's bvalid high. A reset marked done waits from START
  // for the completion strobe of FRAME and falls OFFSET cycles after the
  // strobe's cycle, a quarter period before the edge that ends its cycle.
  localparam int BVALID_WAIT_LIMIT = 20000;
  localparam int DONE_WAIT_LIMIT = 200000;

  typedef enum {
    TRIGGER_NONE,
    TRIGGER_BVALID,
    TRIGGER_DONE
  } reset_trigger_t;

  longint         range_max_cycles;
  int             reset_start       [$];
  int             reset_length      [$];
  bit             reset_placed      [$];
  reset_trigger_t reset_trigger     [$];
  int unsigned    reset_frame       [$];
  int             reset_offset      [$];
  int             reset_strobe_cycle[$];

  initial begin
    int          fd;
    int          line_number;
    int          start_value;
    int          length_value;
    int          offset_value;
    int unsigned frame_value;
    int          fields;
    bit          parsed;
    string       line;
    string       build;
    string       trigger;

    range_max_cycles = param_value("max_cycles", 0, 1'b1, NAME);
    build            = param_word("build", NAME);
    if (build != "" && build != BUILD_NAME)
      tb_error(NAME, $sformatf(
               "range case is for the %s build, testbench has the %s build", build, BUILD_NAME));
    if (param_value("n_streams", longint'(N_STREAMS), 1'b1, NAME) != longint'(N_STREAMS))
      tb_error(NAME, $sformatf("range case has another stream count than the %s build", BUILD_NAME
               ));

    fd          = open_case_file("resets.txt", 1'b1, NAME);
    line_number = 0;
    if (fd != 0) begin
      while ($fgets(
          line, fd
      ) > 0) begin
        line_number++;
        if (skip_line(line)) continue;
        trigger      = "";
        frame_value  = 0;
        offset_value = 0;
        fields       = count_words(line);
        case (fields)
          2: parsed = $sscanf(line, "%d %d", start_value, length_value) == 2;
          3: parsed = $sscanf(line, "%d %d %s", start_value, length_value, trigger) == 3 &&
              trigger == "bvalid";
          5:
          parsed = $sscanf(
              line, "%d %d %s %d %d", start_value, length_value, trigger, frame_value, offset_value
          ) == 5 && trigger == "done" && offset_value >= 0;
          default: parsed = 1'b0;
        endcase
        if (!parsed || start_value < 1 || length_value < 1) begin
          tb_error(NAME, $sformatf(
                   "resets.txt line %0d cannot be parsed: %s", line_number, trim(line)));
          continue;
        end
        reset_start.push_back(start_value);
        reset_length.push_back(length_value);
        reset_placed.push_back(trigger == "");
        reset_trigger.push_back(trigger == "" ? TRIGGER_NONE :
                                trigger == "bvalid" ? TRIGGER_BVALID : TRIGGER_DONE);
        reset_frame.push_back(frame_value);
        reset_offset.push_back(offset_value);
        reset_strobe_cycle.push_back(-1);
      end
      $fclose(fd);
    end
    tb_note(NAME, $sformatf(
            "%s build, range case %s, frame case %s, %0d range resets",
            BUILD_NAME,
            case_dir(),
            frame_case_dir(),
            reset_start.size()
            ));
  end

  // A strobe-triggered reset pulls rst_n low between edges, and the
  // schedule holds it low from the next edge on
  logic scheduled_rst_n = 1'b1;
  logic strobe_reset = 1'b0;
  logic range_rst_n;
  logic range_bvalid;

  assign range_rst_n = scheduled_rst_n && !strobe_reset;

  function automatic bit reset_due(int at_cycle);
    if (at_cycle < 0) return 1'b1;
    foreach (reset_start[i])
    if (reset_placed[i] && at_cycle >= reset_start[i] &&
        at_cycle < reset_start[i] + reset_length[i])
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic void place_triggered(int at_cycle);
    foreach (reset_start[i]) begin
      if (reset_placed[i] || reset_trigger[i] != TRIGGER_BVALID || at_cycle < reset_start[i])
        continue;
      if (range_bvalid === 1'b1) begin
        reset_start[i]  = at_cycle;
        reset_placed[i] = 1'b1;
      end else if (at_cycle >= reset_start[i] + BVALID_WAIT_LIMIT) begin
        tb_error(NAME, $sformatf("range reset %0d saw no bvalid in %0d cycles", i, BVALID_WAIT_LIMIT
                 ));
        reset_start[i]  = at_cycle;
        reset_placed[i] = 1'b1;
      end
    end
  endfunction

  initial begin
    #(PERIOD / 4) scheduled_rst_n = 1'b0;
    forever begin
      @(posedge clk);
      place_triggered(cycle + 1);
      scheduled_rst_n <= !reset_due(cycle + 1);
    end
  end

  // Strobe-triggered resets. The strobe is looked at a quarter period after
  // its cycle starts, and the fall is placed a quarter period before the edge
  // that ends the cycle of the fall. Zero-delay simulation cannot place a
  // fall inside the setup and hold window of that edge, so this stands for
  // it. The count moves on the falling edge, so it is one behind the cycle
  // at the first point and equal to it at the second.
  logic        frame_done_valid;
  logic [31:0] frame_done_number;

  initial begin
    forever begin
      @(posedge clk);
      #(PERIOD / 4);
      strobe_reset = 1'b0;
      foreach (reset_start[i]) begin
        if (reset_placed[i] || reset_trigger[i] != TRIGGER_DONE || reset_strobe_cycle[i] >= 0 ||
            cycle + 1 < reset_start[i])
          continue;
        if (frame_done_valid === 1'b1 && frame_done_number == reset_frame[i]) begin
          reset_strobe_cycle[i] = cycle + 1;
        end else if (cycle + 1 >= reset_start[i] + DONE_WAIT_LIMIT) begin
          tb_error(NAME, $sformatf(
                   "range reset %0d saw no strobe of frame %0d in %0d cycles",
                   i,
                   reset_frame[i],
                   DONE_WAIT_LIMIT
                   ));
          reset_start[i]  = cycle + 1;
          reset_placed[i] = 1'b1;
        end
      end

      #(PERIOD / 2);
      foreach (reset_start[i]) begin
        if (reset_placed[i] || reset_strobe_cycle[i] < 0 ||
            cycle != reset_strobe_cycle[i] + reset_offset[i])
          continue;
        tb_note(NAME, $sformatf(
                "range reset %0d falls in cycle %0d, %0d after the strobe of frame %0d",
                i,
                cycle,
                reset_offset[i],
                reset_frame[i]
                ));
        strobe_reset    = 1'b1;
        reset_start[i]  = cycle;
        reset_placed[i] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Range processor
  // ==========================================================================

  logic [ N_STREAMS-1:0]                  s_axis_tvalid;
  logic [ N_STREAMS-1:0]                  s_axis_tready;
  logic [ N_STREAMS-1:0][AXIS_DATA_W-1:0] s_axis_tdata;
  logic [ N_STREAMS-1:0]                  s_axis_tlast;
  logic                                   seq_frame_pulse;
  logic                                   seq_chirp_pulse;
  logic [ PROFILE_W-1:0]                  seq_profile;
  logic                                   range_psel;
  logic                                   range_penable;
  logic                                   range_pwrite;
  logic [APB_ADDR_W-1:0]                  range_paddr;
  logic [APB_DATA_W-1:0]                  range_pwdata;
  logic [           3:0]                  range_pstrb;
  logic [           2:0]                  range_pprot;
  logic [APB_DATA_W-1:0]                  range_prdata;
  logic                                   range_pready;
  logic                                   range_pslverr;
  logic [  AXI_ID_W-1:0]                  range_awid;
  logic [AXI_ADDR_W-1:0]                  range_awaddr;
  logic [           7:0]                  range_awlen;
  logic [           2:0]                  range_awsize;
  logic [           1:0]                  range_awburst;
  logic [           3:0]                  range_awcache;
  logic [           2:0]                  range_awprot;
  logic                                   range_awvalid;
  logic                                   range_awready;
  logic [AXI_DATA_W-1:0]                  range_wdata;
  logic [AXI_STRB_W-1:0]                  range_wstrb;
  logic                                   range_wlast;
  logic                                   range_wvalid;
  logic                                   range_wready;
  logic [  AXI_ID_W-1:0]                  range_bid;
  logic [           1:0]                  range_bresp;
  logic                                   range_bready;
  logic                                   range_irq;
  logic                                   range_active;

  hrs_top #(
      .N_CHANNELS(N_CHANNELS),
      .N_STREAMS (N_STREAMS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX)
  ) u_range (
      .clk              (clk),
      .rst_n            (range_rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tlast     (s_axis_tlast),
      .seq_frame_pulse  (seq_frame_pulse),
      .seq_chirp_pulse  (seq_chirp_pulse),
      .seq_profile      (seq_profile),
      .apb_psel         (range_psel),
      .apb_penable      (range_penable),
      .apb_pwrite       (range_pwrite),
      .apb_paddr        (range_paddr),
      .apb_pwdata       (range_pwdata),
      .apb_pstrb        (range_pstrb),
      .apb_pprot        (range_pprot),
      .apb_prdata       (range_prdata),
      .apb_pready       (range_pready),
      .apb_pslverr      (range_pslverr),
      .m_axi_awid       (range_awid),
      .m_axi_awaddr     (range_awaddr),
      .m_axi_awlen      (range_awlen),
      .m_axi_awsize     (range_awsize),
      .m_axi_awburst    (range_awburst),
      .m_axi_awcache    (range_awcache),
      .m_axi_awprot     (range_awprot),
      .m_axi_awvalid    (range_awvalid),
      .m_axi_awready    (range_awready),
      .m_axi_wdata      (range_wdata),
      .m_axi_wstrb      (range_wstrb),
      .m_axi_wlast      (range_wlast),
      .m_axi_wvalid     (range_wvalid),
      .m_axi_wready     (range_wready),
      .m_axi_bid        (range_bid),
      .m_axi_bresp      (range_bresp),
      .m_axi_bvalid     (range_bvalid),
      .m_axi_bready     (range_bready),
      .irq              (range_irq),
      .frame_done_valid (frame_done_valid),
      .frame_done_number(frame_done_number),
      .active           (range_active)
  );

  hrs_port_checker #(
      .N_STREAMS(N_STREAMS)
  ) u_range_port_checker (
      .clk          (clk),
      .rst_n        (range_rst_n),
      .s_axis_tready(s_axis_tready),
      .m_axi_awvalid(range_awvalid),
      .m_axi_wvalid (range_wvalid),
      .m_axi_bready (range_bready),
      .apb_pready   (range_pready),
      .apb_pslverr  (range_pslverr),
      .apb_psel     (range_psel),
      .apb_penable  (range_penable),
      .irq          (range_irq)
  );

  // The range testbench binds these rules to its own memory model
  hrs_axi_mem_checker u_range_axi_checker (
      .clk          (clk),
      .rst_n        (range_rst_n),
      .m_axi_awid   (range_awid),
      .m_axi_awaddr (range_awaddr),
      .m_axi_awlen  (range_awlen),
      .m_axi_awsize (range_awsize),
      .m_axi_awburst(range_awburst),
      .m_axi_awcache(range_awcache),
      .m_axi_awprot (range_awprot),
      .m_axi_awvalid(range_awvalid),
      .m_axi_awready(range_awready),
      .m_axi_wdata  (range_wdata),
      .m_axi_wstrb  (range_wstrb),
      .m_axi_wlast  (range_wlast),
      .m_axi_wvalid (range_wvalid),
      .m_axi_wready (range_wready),
      .m_axi_bresp  (range_bresp),
      .m_axi_bvalid (range_bvalid),
      .m_axi_bready (range_bready)
  );

  logic        [N_STREAMS-1:0] stream_done;
  int unsigned                 input_wait         [N_STREAMS];
  int unsigned                 beats_sent         [N_STREAMS];
  logic                        sequencer_done;
  logic                        range_program_done;

  for (genvar stream = 0; stream < N_STREAMS; stream++) begin : g_stream
    hrs_axis_bfm #(
        .STREAM(stream)
    ) u_axis_bfm (
        .clk       (clk),
        .rst_n     (range_rst_n),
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
      .rst_n          (range_rst_n),
      .cycle          (cycle),
      .seq_frame_pulse(seq_frame_pulse),
      .seq_chirp_pulse(seq_chirp_pulse),
      .seq_profile    (seq_profile),
      .done           (sequencer_done)
  );

  hrs_apb_bfm u_range_apb (
      .clk        (clk),
      .rst_n      (range_rst_n),
      .cycle      (cycle),
      .apb_psel   (range_psel),
      .apb_penable(range_penable),
      .apb_pwrite (range_pwrite),
      .apb_paddr  (range_paddr),
      .apb_pwdata (range_pwdata),
      .apb_pstrb  (range_pstrb),
      .apb_pprot  (range_pprot),
      .apb_prdata (range_prdata),
      .apb_pready (range_pready),
      .apb_pslverr(range_pslverr),
      .irq        (range_irq),
      .done       (range_program_done)
  );

  // ==========================================================================
  // Frame processor
  // ==========================================================================

  logic         frame_rst_n;
  logic         host_done_valid;
  logic [ 31:0] host_done_number;
  logic         host_range_active;
  logic         done_valid;
  logic [ 31:0] done_number;
  logic         frame_psel;
  logic         frame_penable;
  logic         frame_pwrite;
  logic [ 11:0] frame_paddr;
  logic [ 31:0] frame_pwdata;
  logic [  3:0] frame_pstrb;
  logic [  2:0] frame_pprot;
  logic [ 31:0] frame_prdata;
  logic         frame_pready;
  logic         frame_pslverr;
  logic [  3:0] frame_arid;
  logic [ 31:0] frame_araddr;
  logic [  7:0] frame_arlen;
  logic [  2:0] frame_arsize;
  logic [  1:0] frame_arburst;
  logic [  3:0] frame_arcache;
  logic [  2:0] frame_arprot;
  logic         frame_arvalid;
  logic         frame_arready;
  logic [  3:0] frame_rid;
  logic [255:0] frame_rdata;
  logic [  1:0] frame_rresp;
  logic         frame_rlast;
  logic         frame_rvalid;
  logic         frame_rready;
  logic [  3:0] frame_awid;
  logic [ 31:0] frame_awaddr;
  logic [  7:0] frame_awlen;
  logic [  2:0] frame_awsize;
  logic [  1:0] frame_awburst;
  logic [  3:0] frame_awcache;
  logic [  2:0] frame_awprot;
  logic         frame_awvalid;
  logic         frame_awready;
  logic [255:0] frame_wdata;
  logic [ 31:0] frame_wstrb;
  logic         frame_wlast;
  logic         frame_wvalid;
  logic         frame_wready;
  logic [  3:0] frame_bid;
  logic [  1:0] frame_bresp;
  logic         frame_bvalid;
  logic         frame_bready;
  logic         frame_irq;

  // The range processor drives the completion ports. A program's
  // range_active command is merged in, and its range_done waits for the
  // range processor's strobe of that frame instead of driving one.
  assign done_valid  = frame_done_valid;
  assign done_number = frame_done_number;

  hrs_frame_top #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) u_frame (
      .clk              (clk),
      .rst_n            (frame_rst_n),
      .range_done_valid (done_valid),
      .range_done_number(done_number),
      .range_active     (range_active && host_range_active),
      .apb_psel         (frame_psel),
      .apb_penable      (frame_penable),
      .apb_pwrite       (frame_pwrite),
      .apb_paddr        (frame_paddr),
      .apb_pwdata       (frame_pwdata),
      .apb_pstrb        (frame_pstrb),
      .apb_pprot        (frame_pprot),
      .apb_prdata       (frame_prdata),
      .apb_pready       (frame_pready),
      .apb_pslverr      (frame_pslverr),
      .m_axi_arid       (frame_arid),
      .m_axi_araddr     (frame_araddr),
      .m_axi_arlen      (frame_arlen),
      .m_axi_arsize     (frame_arsize),
      .m_axi_arburst    (frame_arburst),
      .m_axi_arcache    (frame_arcache),
      .m_axi_arprot     (frame_arprot),
      .m_axi_arvalid    (frame_arvalid),
      .m_axi_arready    (frame_arready),
      .m_axi_rid        (frame_rid),
      .m_axi_rdata      (frame_rdata),
      .m_axi_rresp      (frame_rresp),
      .m_axi_rlast      (frame_rlast),
      .m_axi_rvalid     (frame_rvalid),
      .m_axi_rready     (frame_rready),
      .m_axi_awid       (frame_awid),
      .m_axi_awaddr     (frame_awaddr),
      .m_axi_awlen      (frame_awlen),
      .m_axi_awsize     (frame_awsize),
      .m_axi_awburst    (frame_awburst),
      .m_axi_awcache    (frame_awcache),
      .m_axi_awprot     (frame_awprot),
      .m_axi_awvalid    (frame_awvalid),
      .m_axi_awready    (frame_awready),
      .m_axi_wdata      (frame_wdata),
      .m_axi_wstrb      (frame_wstrb),
      .m_axi_wlast      (frame_wlast),
      .m_axi_wvalid     (frame_wvalid),
      .m_axi_wready     (frame_wready),
      .m_axi_bid        (frame_bid),
      .m_axi_bresp      (frame_bresp),
      .m_axi_bvalid     (frame_bvalid),
      .m_axi_bready     (frame_bready),
      .irq              (frame_irq)
  );

  mem_config_t       mem_config;
  logic        [4:0] frame_handshakes;
  longint            frame_max_cycles;
  logic              frame_program_done;
  logic              memory_idle;
  int unsigned       protocol_errors;
  logic              end_of_test = 1'b0;

  assign frame_handshakes[MEM_AR] = frame_arvalid && frame_arready;
  assign frame_handshakes[MEM_R]  = frame_rvalid && frame_rready;
  assign frame_handshakes[MEM_AW] = frame_awvalid && frame_awready;
  assign frame_handshakes[MEM_W]  = frame_wvalid && frame_wready;
  assign frame_handshakes[MEM_B]  = frame_bvalid && frame_bready;

  hrs_frame_host #(
      .INITIAL_RESET(INITIAL_RESET),
      .PERIOD       (PERIOD),
      .SYSTEM       (1'b1)
  ) u_frame_host (
      .clk               (clk),
      .cycle             (cycle),
      .rst_n             (frame_rst_n),
      .apb_psel          (frame_psel),
      .apb_penable       (frame_penable),
      .apb_pwrite        (frame_pwrite),
      .apb_paddr         (frame_paddr),
      .apb_pwdata        (frame_pwdata),
      .apb_pstrb         (frame_pstrb),
      .apb_pprot         (frame_pprot),
      .apb_prdata        (frame_prdata),
      .apb_pready        (frame_pready),
      .apb_pslverr       (frame_pslverr),
      .irq               (frame_irq),
      .range_done_valid  (host_done_valid),
      .range_done_number (host_done_number),
      .range_active      (host_range_active),
      .system_done_valid (frame_done_valid),
      .system_done_number(frame_done_number),
      .system_rst_n      (range_rst_n),
      .system_active     (range_active),
      .mem_config        (mem_config),
      .handshakes        (frame_handshakes),
      .max_cycles        (frame_max_cycles),
      .done              (frame_program_done),
      .end_of_test       (end_of_test)
  );

  // ==========================================================================
  // Memory
  // ==========================================================================

  hrs_frame_axi_mem #(
      .WRITE_PORTS  (2),
      .LOAD_INIT    (1'b0),
      .INIT_REQUIRED(1'b0),
      .BEAT_LOG_PORT(RANGE_PORT)
  ) u_axi_mem (
      .clk            (clk),
      .cycle          (cycle),
      .config_in      (mem_config),
      .read_rst_n     (frame_rst_n),
      .m_axi_arid     (frame_arid),
      .m_axi_araddr   (frame_araddr),
      .m_axi_arlen    (frame_arlen),
      .m_axi_arvalid  (frame_arvalid),
      .m_axi_arready  (frame_arready),
      .m_axi_rid      (frame_rid),
      .m_axi_rdata    (frame_rdata),
      .m_axi_rresp    (frame_rresp),
      .m_axi_rlast    (frame_rlast),
      .m_axi_rvalid   (frame_rvalid),
      .m_axi_rready   (frame_rready),
      .write_rst_n    ({range_rst_n, frame_rst_n}),
      .m_axi_awid     ({range_awid, frame_awid}),
      .m_axi_awaddr   ({range_awaddr, frame_awaddr}),
      .m_axi_awlen    ({range_awlen, frame_awlen}),
      .m_axi_awvalid  ({range_awvalid, frame_awvalid}),
      .m_axi_awready  ({range_awready, frame_awready}),
      .m_axi_wdata    ({range_wdata, frame_wdata}),
      .m_axi_wstrb    ({range_wstrb, frame_wstrb}),
      .m_axi_wlast    ({range_wlast, frame_wlast}),
      .m_axi_wvalid   ({range_wvalid, frame_wvalid}),
      .m_axi_wready   ({range_wready, frame_wready}),
      .m_axi_bid      ({range_bid, frame_bid}),
      .m_axi_bresp    ({range_bresp, frame_bresp}),
      .m_axi_bvalid   ({range_bvalid, frame_bvalid}),
      .m_axi_bready   ({range_bready, frame_bready}),
      .idle           (memory_idle),
      .protocol_errors(protocol_errors),
      .end_of_test    (end_of_test)
  );

  // ==========================================================================
  // Results
  // ==========================================================================

  // Interrupt time of the range processor, which its checker reads
  int unsigned range_irq_cycles = 0;

  always @(posedge clk) if (cycle >= 0 && range_irq === 1'b1) range_irq_cycles++;

  // Every completion strobe in order, with the number of range resets
  // before it, in the range testbench's frame_done.txt
  int unsigned frame_done_numbers    [$];
  int          frame_done_generations[$];
  int          frame_done_cycles     [$];
  int          range_generation = -1;

  always @(negedge range_rst_n) range_generation++;

  always @(posedge clk) begin
    if (frame_done_valid === 1'b1) begin
      frame_done_numbers.push_back(frame_done_number);
      frame_done_generations.push_back(range_generation);
      frame_done_cycles.push_back(cycle);
    end else if (range_active === 1'b1 && frame_done_valid !== 1'b0) begin
      tb_error(NAME, $sformatf("frame_done_valid is %b in cycle %0d", frame_done_valid, cycle));
    end
  end

  function automatic void write_frame_done();
    int fd;
    fd = open_run_file("frame_done.txt", NAME);
    if (fd == 0) return;
    foreach (frame_done_numbers[i])
    $fdisplay(fd, "%0d %0d", frame_done_numbers[i], frame_done_generations[i]);
    $fclose(fd);
  endfunction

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
    foreach (reset_strobe_cycle[i])
    if (reset_trigger[i] == TRIGGER_DONE)
      $fdisplay(fd, "reset_%0d_strobe %0d", i, reset_strobe_cycle[i]);
    foreach (frame_done_cycles[i]) $fdisplay(fd, "strobe_%0d %0d", i, frame_done_cycles[i]);
    $fdisplay(fd, "axi_protocol_errors %0d", protocol_errors);
    $fdisplay(fd, "irq_cycles %0d", range_irq_cycles);
    $fclose(fd);
  endfunction

  // ==========================================================================
  // End of run
  // ==========================================================================

  int     drain_cycles;
  longint max_cycles;
  bit     keep_going;
  bit     finishing = 1'b0;

  initial begin
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = DEFAULT_DRAIN;
    keep_going = $test$plusargs("keep_going");
  end

  // The frame program waits for range frames, so the two budgets add up
  assign max_cycles = range_max_cycles + frame_max_cycles;

  function automatic string pending();
    string text;
    text = "";
    if (stream_done != '1) text = {text, "range streams, "};
    if (!sequencer_done) text = {text, "pulses, "};
    if (!range_program_done) text = {text, "range program, "};
    if (!frame_program_done) text = {text, "frame program, "};
    if (text == "") return "drain";
    return text.substr(0, text.len() - 3);
  endfunction

  task automatic finish_test(string reason);
    finishing = 1'b1;
    write_stats();
    write_frame_done();
    end_of_test = 1'b1;
    @(posedge clk);
    $fflush();
    if (reason == "" && error_count == 0) begin
      $display("TEST PASSED (cycle %0d)", cycle);
      $finish;
    end else begin
      if (reason == "") reason = $sformatf("%0d errors, first: %s", error_count, first_error);
      $display("TEST FAILED: %s", reason);
      $error("%s", reason);
      $fatal(1, "%s", reason);
    end
  endtask

  always @(posedge clk) if (error_count != 0 && !keep_going && !finishing) finish_test("");

  always @(posedge clk)
    if (longint'(cycle) > max_cycles && !finishing)
      finish_test(
          $sformatf(
          "watchdog, cycle %0d passed max_cycles %0d (waiting for %s)", cycle, max_cycles, pending()
          ));

  initial begin
    int quiet_cycles;
    do
    @(posedge clk);
    while (!(stream_done == '1 && sequencer_done && range_program_done && frame_program_done));
    tb_note(NAME, $sformatf("stimulus done in cycle %0d, draining", cycle));
    quiet_cycles = 0;
    while (quiet_cycles < drain_cycles) begin
      @(posedge clk);
      if (memory_idle && !frame_arvalid && !frame_awvalid && !frame_wvalid && !range_awvalid &&
          !range_wvalid)
        quiet_cycles++;
      else quiet_cycles = 0;
    end
    if (!finishing) finish_test("");
  end

endmodule
