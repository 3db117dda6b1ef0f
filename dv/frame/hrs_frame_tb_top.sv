// ----------------------------------------------------------------------------
// hrs_frame_tb_top.sv : top-level testbench of the frame processor
// ----------------------------------------------------------------------------

module hrs_frame_tb_top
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
  localparam int N_LANES = SMALL ? 1 : 2;
  localparam string BUILD_NAME = SMALL ? "small" : "large";

  localparam realtime PERIOD = 3.125ns;
  localparam int INITIAL_RESET = 16;
  localparam string NAME = "testbench";

  // ==========================================================================
  // Clock and cycle count
  // ==========================================================================

  // The count moves on the falling edge, so every process woken by a rising
  // edge reads the number of that edge.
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
  // Block under test
  // ==========================================================================

  logic         rst_n;
  logic         range_done_valid;
  logic [ 31:0] range_done_number;
  logic         range_active;
  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [ 11:0] apb_paddr;
  logic [ 31:0] apb_pwdata;
  logic [  3:0] apb_pstrb;
  logic [  2:0] apb_pprot;
  logic [ 31:0] apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;
  logic [  3:0] m_axi_arid;
  logic [ 31:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  3:0] m_axi_awid;
  logic [ 31:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic         irq;

  hrs_frame_top #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .range_done_valid (range_done_valid),
      .range_done_number(range_done_number),
      .range_active     (range_active),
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
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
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
      .irq              (irq)
  );

  // ==========================================================================
  // Host and memory
  // ==========================================================================

  mem_config_t       mem_config;
  logic        [4:0] handshakes;
  longint            max_cycles;
  logic              program_done;
  logic              memory_idle;
  int unsigned       protocol_errors;
  logic              end_of_test = 1'b0;

  assign handshakes[MEM_AR] = m_axi_arvalid && m_axi_arready;
  assign handshakes[MEM_R]  = m_axi_rvalid && m_axi_rready;
  assign handshakes[MEM_AW] = m_axi_awvalid && m_axi_awready;
  assign handshakes[MEM_W]  = m_axi_wvalid && m_axi_wready;
  assign handshakes[MEM_B]  = m_axi_bvalid && m_axi_bready;

  hrs_frame_host #(
      .INITIAL_RESET(INITIAL_RESET),
      .PERIOD       (PERIOD)
  ) u_host (
      .clk               (clk),
      .cycle             (cycle),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .range_done_valid  (range_done_valid),
      .range_done_number (range_done_number),
      .range_active      (range_active),
      .system_done_valid (1'b0),
      .system_done_number('0),
      .system_rst_n      (1'b1),
      .system_active     (1'b1),
      .mem_config        (mem_config),
      .handshakes        (handshakes),
      .max_cycles        (max_cycles),
      .done              (program_done),
      .end_of_test       (end_of_test)
  );

  hrs_frame_axi_mem #(
      .WRITE_PORTS  (1),
      .INIT_REQUIRED(1'b1)
  ) u_axi_mem (
      .clk            (clk),
      .cycle          (cycle),
      .config_in      (mem_config),
      .read_rst_n     (rst_n),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .write_rst_n    (rst_n),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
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
      .protocol_errors(protocol_errors),
      .end_of_test    (end_of_test)
  );

  // ==========================================================================
  // End of run
  // ==========================================================================

  int drain_cycles;

  initial begin
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = DEFAULT_DRAIN;
    tb_note(NAME, $sformatf("%s build, case %s, run %s", BUILD_NAME, case_dir(), run_dir()));
  end

  // The first error ends the run near its cause, unless +keep_going asks
  // for the whole run, which still fails at the end.
  bit keep_going;
  bit finishing = 1'b0;

  initial keep_going = $test$plusargs("keep_going");

  task automatic finish_test(string reason);
    finishing   = 1'b1;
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
      finish_test($sformatf(
                  "watchdog, cycle %0d passed max_cycles %0d (%s)",
                  cycle,
                  max_cycles,
                  program_done ? "draining the memory" : "program running"
                  ));

  // After end the block must leave both AXI ports quiet for the drain
  initial begin
    int quiet_cycles;
    do @(posedge clk); while (!program_done);
    quiet_cycles = 0;
    while (quiet_cycles < drain_cycles) begin
      @(posedge clk);
      if (memory_idle && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid) quiet_cycles++;
      else quiet_cycles = 0;
    end
    if (!finishing) finish_test("");
  end

endmodule
