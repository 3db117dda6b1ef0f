// ----------------------------------------------------------------------------
// tb_frame_axi_mem.sv : random traffic against the frame memory model
// ----------------------------------------------------------------------------

module tb_frame_axi_mem;

  import hrs_tb_pkg::*;
  import hrs_frame_tb_pkg::*;

  timeunit 1ns; timeprecision 100fs;

  localparam int PORTS = 2;
  localparam int BEAT_BYTES = 32;
  localparam int REGION = 32'h0001_0000;  // addresses used, from 0
  localparam int WRITE_BURSTS = 400;
  localparam int READ_BURSTS = 600;
  localparam int MAX_CYCLES = 200000;
  localparam int LATENCY_MIN = 3;
  localparam int FIXED_LATENCY = 5;
  localparam int ISOLATED_READS = 100;
  localparam int LATENCY_MAX = 40;
  localparam logic [31:0] READ_ERROR_LOW = 32'h0000_8000;
  localparam logic [31:0] READ_ERROR_HIGH = 32'h0000_8400;
  localparam logic [31:0] WRITE_ERROR_LOW = 32'h0000_4000;
  localparam logic [31:0] WRITE_ERROR_HIGH = 32'h0000_4200;
  localparam string NAME = "memory test";

  logic clk = 1'b0;
  int   cycle = 0;

  initial
    forever begin
      #1.5625ns clk = 1'b1;
      #1.5625ns clk = 1'b0;
      cycle++;
    end

  // ==========================================================================
  // Memory under test
  // ==========================================================================

  mem_config_t                    mem_config;
  logic                           rst_n;
  logic        [     31:0]        araddr;
  logic        [      7:0]        arlen;
  logic                           arvalid;
  logic                           arready;
  logic        [      3:0]        rid;
  logic        [    255:0]        rdata;
  logic        [      1:0]        rresp;
  logic                           rlast;
  logic                           rvalid;
  logic        [PORTS-1:0][ 31:0] awaddr;
  logic        [PORTS-1:0][  7:0] awlen;
  logic        [PORTS-1:0]        awvalid;
  logic        [PORTS-1:0]        awready;
  logic        [PORTS-1:0][255:0] wdata;
  logic        [PORTS-1:0][ 31:0] wstrb;
  logic        [PORTS-1:0]        wlast;
  logic        [PORTS-1:0]        wvalid;
  logic        [PORTS-1:0]        wready;
  logic        [PORTS-1:0][  3:0] bid;
  logic        [PORTS-1:0][  1:0] bresp;
  logic        [PORTS-1:0]        bvalid;
  logic                           idle;
  int unsigned                    protocol_errors;
  logic                           end_of_test = 1'b0;

  hrs_frame_axi_mem #(
      .WRITE_PORTS  (PORTS),
      .LOAD_INIT    (1'b0),
      .INIT_REQUIRED(1'b0)
  ) u_mem (
      .clk            (clk),
      .cycle          (cycle),
      .config_in      (mem_config),
      .read_rst_n     (rst_n),
      .m_axi_arid     ('0),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (1'b1),
      .write_rst_n    ({PORTS{rst_n}}),
      .m_axi_awid     ('0),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   ({PORTS{1'b1}}),
      .idle           (idle),
      .protocol_errors(protocol_errors),
      .end_of_test    (end_of_test)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================

  // Bytes written so far. A byte never written reads as zero.
  logic [ 7:0] reference[int unsigned];
  logic [31:0] draws;

  function automatic logic [255:0] expected_beat(logic [31:0] address);
    logic [255:0] beat;
    beat = '0;
    for (int i = 0; i < BEAT_BYTES; i++)
    if (reference.exists(address + i)) beat[i*8+:8] = reference[address+i];
    return beat;
  endfunction

  function automatic bit in_range(logic [31:0] address, logic [31:0] low, logic [31:0] high);
    return address >= low && address < high;
  endfunction

  // A burst of 1 to 16 beats inside one 4 KB page of a part of the region.
  // Each write port has a half of its own, so their bursts never overlap.
  function automatic void draw_burst(ref logic [31:0] state, input int part, input int parts,
                                     output logic [31:0] address, output logic [7:0] len);
    int beats;
    int page_beat;
    int pages;
    pages = REGION / 4096 / parts;
    beats = int'(next_random(state) % 16) + 1;
    page_beat = int'(next_random(state) % (4096 / BEAT_BYTES - beats + 1));
    address =
        32'((part * pages + int'(next_random(state) % pages)) * 4096 + page_beat * BEAT_BYTES);
    len = 8'(beats - 1);
  endfunction

  // ==========================================================================
  // Write ports
  // ==========================================================================

  // Bursts of a port are written one at a time. Every third burst offers
  // its W data first and its address a few cycles later.
  int writes_done[PORTS];
  int write_errors_seen;

  for (genvar port = 0; port < PORTS; port++) begin : g_writer
    initial begin
      logic [ 31:0] address;
      logic [  7:0] len;
      logic [255:0] data;
      logic [ 31:0] strobe;
      logic [ 31:0] local_draws;
      bit           error;
      int           address_delay;

      local_draws = seed_state(seed_plusarg(), 71 + port);
      awvalid[port] = 1'b0;
      wvalid[port] = 1'b0;
      wlast[port] = 1'b0;
      awaddr[port] = '0;
      awlen[port] = '0;
      wdata[port] = '0;
      wstrb[port] = '0;
      writes_done[port] = 0;
      wait (rst_n);
      @(posedge clk);

      for (int burst = 0; burst < WRITE_BURSTS; burst++) begin
        draw_burst(local_draws, port, PORTS, address, len);
        error = in_range(address, WRITE_ERROR_LOW, WRITE_ERROR_HIGH);
        address_delay = burst % 3 == 0 ? int'(next_random(local_draws) % 5) + 1 : 0;
        fork
          begin
            repeat (address_delay) @(posedge clk);
            awaddr[port]  <= address;
            awlen[port]   <= len;
            awvalid[port] <= 1'b1;
            do @(posedge clk); while (!awready[port]);
            awvalid[port] <= 1'b0;
          end
          begin
            for (int beat = 0; beat <= int'(len); beat++) begin
              for (int i = 0; i < 8; i++) data[i*32+:32] = next_random(local_draws);
              strobe = next_random(local_draws) % 4 == 0 ? next_random(local_draws) : '1;
              wdata[port]  <= data;
              wstrb[port]  <= strobe;
              wlast[port]  <= beat == int'(len);
              wvalid[port] <= 1'b1;
              do @(posedge clk); while (!wready[port]);
              if (!error)
                for (int i = 0; i < BEAT_BYTES; i++)
                if (strobe[i]) reference[address+beat*BEAT_BYTES+i] = data[i*8+:8];
            end
            wvalid[port] <= 1'b0;
            wlast[port]  <= 1'b0;
          end
        join
        do @(posedge clk); while (!bvalid[port]);
        if (bresp[port] != (error ? 2'b10 : 2'b00))
          tb_error(NAME, $sformatf(
                   "port %0d: bresp %0d for a burst at %08x", port, bresp[port], address));
        if (error) write_errors_seen++;
        writes_done[port]++;
      end
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  // Bursts are issued up to 64 ahead of their data. The data expected is
  // taken when the burst is issued, so reads run only once writing ended.
  typedef struct {
    logic [31:0] address;
    int          beats;
    int          issue_cycle;
    bit          isolated;
  } read_t;

  read_t reads_open[$];
  int    reads_done = 0;
  int    read_errors_seen = 0;
  int    read_beat = 0;
  bit    reading = 1'b0;

  initial begin
    logic [31:0] address;
    logic [ 7:0] len;
    arvalid = 1'b0;
    araddr  = '0;
    arlen   = '0;
    wait (reading);

    // First alone on a fixed latency with no R stalls, then up to 64 ahead
    mem_config.latency_min = 16'(FIXED_LATENCY);
    mem_config.latency_max = 16'(FIXED_LATENCY);
    mem_config.stall_percent[MEM_R] = '0;
    for (int burst = 0; burst < READ_BURSTS; burst++) begin
      if (burst == ISOLATED_READS) begin
        arvalid <= 1'b0;
        while (reads_open.size() != 0) @(posedge clk);
        mem_config.latency_min = 16'(LATENCY_MIN);
        mem_config.latency_max = 16'(LATENCY_MAX);
        mem_config.stall_percent[MEM_R] = 7'd30;
      end
      draw_burst(draws, 0, 1, address, len);

      // arvalid stays high from one burst to the next. It is lowered only
      // where the next burst waits, because one simulator does not keep the
      // order of two nonblocking writes in one time step.
      if (reads_open.size() >= (burst < ISOLATED_READS ? 1 : 64)) begin
        arvalid <= 1'b0;
        while (reads_open.size() >= (burst < ISOLATED_READS ? 1 : 64)) @(posedge clk);
      end
      araddr  <= address;
      arlen   <= len;
      arvalid <= 1'b1;
      do @(posedge clk); while (!arready);
      reads_open.push_back('{address, int'(len) + 1, cycle, burst < ISOLATED_READS});
    end
    arvalid <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && rvalid) begin
      if (reads_open.size() == 0) begin
        tb_error(NAME, $sformatf("R beat with no burst open in cycle %0d", cycle));
      end else begin
        if (read_beat == 0 && (reads_open[0].isolated ?
            cycle - reads_open[0].issue_cycle != FIXED_LATENCY :
            cycle - reads_open[0].issue_cycle < LATENCY_MIN))
          tb_error(NAME, $sformatf(
                   "burst at %08x returned after %0d cycles",
                   reads_open[0].address,
                   cycle - reads_open[0].issue_cycle
                   ));
        if (rlast != (read_beat == reads_open[0].beats - 1))
          tb_error(NAME, $sformatf(
                   "rlast %0d on beat %0d of %0d", rlast, read_beat, reads_open[0].beats));
        if (in_range(reads_open[0].address, READ_ERROR_LOW, READ_ERROR_HIGH)) begin
          if (rresp != 2'b10) tb_error(NAME, $sformatf("rresp %0d in the error range", rresp));
          read_errors_seen++;
        end else if (rresp != 2'b00 || rdata != expected_beat(
                reads_open[0].address + read_beat * BEAT_BYTES
            )) begin
          tb_error(NAME, $sformatf(
                   "beat %0d of the burst at %08x: rresp %0d, data differs",
                   read_beat,
                   reads_open[0].address,
                   rresp
                   ));
        end
        if (rlast) begin
          void'(reads_open.pop_front());
          read_beat = 0;
          reads_done++;
        end else begin
          read_beat++;
        end
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    draws = seed_state(seed_plusarg(), 67);
    mem_config = MEM_CONFIG_DEFAULT;
    mem_config.stall_percent = {7'd30, 7'd30, 7'd30, 7'd30, 7'd30};
    mem_config.latency_min = 16'(LATENCY_MIN);
    mem_config.latency_max = 16'(LATENCY_MAX);
    mem_config.read_error_count = 5'd1;
    mem_config.read_error_low[0] = READ_ERROR_LOW;
    mem_config.read_error_high[0] = READ_ERROR_HIGH;
    mem_config.write_error_count = 5'd1;
    mem_config.write_error_low[0] = WRITE_ERROR_LOW;
    mem_config.write_error_high[0] = WRITE_ERROR_HIGH;
    rst_n = 1'b1;
    #1ps rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1ns rst_n = 1'b1;

    wait (writes_done[0] == WRITE_BURSTS && writes_done[1] == WRITE_BURSTS);
    reading = 1'b1;
    wait (reads_done == READ_BURSTS);
    repeat (10) @(posedge clk);
    if (!idle) tb_error(NAME, "memory not idle at the end");
    if (protocol_errors != 0) tb_error(NAME, "the memory saw protocol errors");
    if (write_errors_seen == 0 || read_errors_seen == 0)
      tb_error(
          NAME, $sformatf(
          "no error range was hit (%0d write, %0d read bursts)", write_errors_seen, read_errors_seen
          ));
    end_of_test = 1'b1;
    @(posedge clk);
    if (error_count == 0) $display("TEST PASSED (cycle %0d)", cycle);
    else $fatal(1, "%0d errors, first: %s", error_count, first_error);
    $finish;
  end

  initial begin
    wait (cycle == MAX_CYCLES);
    $fatal(1, "watchdog, cycle %0d", cycle);
  end

endmodule
