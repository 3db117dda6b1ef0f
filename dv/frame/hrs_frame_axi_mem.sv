// ----------------------------------------------------------------------------
// hrs_frame_axi_mem.sv : AXI4 memory with one read and several write ports
// ----------------------------------------------------------------------------

module hrs_frame_axi_mem
  import hrs_tb_pkg::*;
  import hrs_frame_tb_pkg::*;
#(
    parameter  int WRITE_PORTS   = 1,
    // Loads mem_init.hex of the frame case. A system case starts empty.
    parameter  bit LOAD_INIT     = 1'b1,
    // Port whose stored beats are also logged in the range processor's
    // mem_writes.txt format, none when negative
    parameter  int BEAT_LOG_PORT = -1,
    parameter  int ADDR_W        = 32,
    parameter  int DATA_W        = 256,
    parameter  int ID_W          = 4,
    parameter  bit INIT_REQUIRED = 1'b1,
    localparam int STRB_W        = DATA_W / 8
) (
    input  logic                                      clk,
    input  int                                        cycle,
    input  mem_config_t                               config_in,
    input  logic                                      read_rst_n,
    input  logic        [       ID_W-1:0]             m_axi_arid,
    input  logic        [     ADDR_W-1:0]             m_axi_araddr,
    input  logic        [            7:0]             m_axi_arlen,
    input  logic                                      m_axi_arvalid,
    output logic                                      m_axi_arready,
    output logic        [       ID_W-1:0]             m_axi_rid,
    output logic        [     DATA_W-1:0]             m_axi_rdata,
    output logic        [            1:0]             m_axi_rresp,
    output logic                                      m_axi_rlast,
    output logic                                      m_axi_rvalid,
    input  logic                                      m_axi_rready,
    input  logic        [WRITE_PORTS-1:0]             write_rst_n,
    input  logic        [WRITE_PORTS-1:0][  ID_W-1:0] m_axi_awid,
    input  logic        [WRITE_PORTS-1:0][ADDR_W-1:0] m_axi_awaddr,
    input  logic        [WRITE_PORTS-1:0][       7:0] m_axi_awlen,
    input  logic        [WRITE_PORTS-1:0]             m_axi_awvalid,
    output logic        [WRITE_PORTS-1:0]             m_axi_awready,
    input  logic        [WRITE_PORTS-1:0][DATA_W-1:0] m_axi_wdata,
    input  logic        [WRITE_PORTS-1:0][STRB_W-1:0] m_axi_wstrb,
    input  logic        [WRITE_PORTS-1:0]             m_axi_wlast,
    input  logic        [WRITE_PORTS-1:0]             m_axi_wvalid,
    output logic        [WRITE_PORTS-1:0]             m_axi_wready,
    output logic        [WRITE_PORTS-1:0][  ID_W-1:0] m_axi_bid,
    output logic        [WRITE_PORTS-1:0][       1:0] m_axi_bresp,
    output logic        [WRITE_PORTS-1:0]             m_axi_bvalid,
    input  logic        [WRITE_PORTS-1:0]             m_axi_bready,
    output logic                                      idle,
    output int unsigned                               protocol_errors,
    input  logic                                      end_of_test
);

  localparam string NAME = "axi memory";
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int INDEX_W = ADDR_W - BEAT_SHIFT;
  localparam int MAX_BEATS = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [INDEX_W-1:0] beat_index_t;

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic [     DATA_W-1:0] memory       [beat_index_t];
  logic [WRITE_PORTS-1:0] writers      [beat_index_t];
  int                     beat_log_fd;
  logic [           31:0] read_random;
  logic [           31:0] write_random;
  int                     read_log_fd;
  int                     write_log_fd [ WRITE_PORTS];

  function automatic logic [DATA_W-1:0] read_beat(logic [ADDR_W-1:0] address);
    beat_index_t index;
    index = address[ADDR_W-1:BEAT_SHIFT];
    if (memory.exists(index)) return memory[index];
    return '0;
  endfunction

  function automatic logic [DATA_W-1:0] random_beat(ref logic [31:0] state);
    logic [DATA_W-1:0] beat;
    for (int i = 0; i < DATA_W / 32; i++) beat[i*32+:32] = next_random(state);
    return beat;
  endfunction

  function automatic logic [DATA_W-1:0] merge_bytes(
      logic [DATA_W-1:0] old_beat, logic [DATA_W-1:0] new_beat, logic [STRB_W-1:0] strobe);
    for (int i = 0; i < STRB_W; i++) if (strobe[i]) old_beat[i*8+:8] = new_beat[i*8+:8];
    return old_beat;
  endfunction

  function automatic int draw_percent(ref logic [31:0] state);
    return int'(next_random(state) % 32'd100);
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    tb_error(NAME, $sformatf("cycle %0d: %s", cycle, message));
  endfunction

  // Memory image, one 32-byte beat a line: address, then the beat with byte 0
  // in the last two digits
  function automatic void load_image(string path);
    int                 fd;
    int                 line_number;
    string              line;
    string              words       [$];
    logic  [ADDR_W-1:0] address;
    logic  [DATA_W-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      if (INIT_REQUIRED) tb_error(NAME, {"cannot open ", path});
      return;
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !parse_hex_word(
              words[0], ADDR_W / 4
          ) || !parse_hex_word(
              words[1], DATA_W / 4
          )) begin
        tb_error(NAME, $sformatf("%s line %0d cannot be parsed", path, line_number));
        continue;
      end
      void'($sscanf(words[0], "%h", address));
      void'($sscanf(words[1], "%h", data));
      if (address[BEAT_SHIFT-1:0] != '0) begin
        tb_error(NAME, $sformatf(
                 "%s line %0d: address %08x is not beat aligned", path, line_number, address));
        continue;
      end
      memory[address[ADDR_W-1:BEAT_SHIFT]] = data;
    end
    $fclose(fd);
    tb_note(NAME, $sformatf("%0d beats loaded from %s", memory.size(), path));
  endfunction

  // Final content of every beat that one port wrote
  function automatic void dump_written(string path, int port);
    int          fd;
    beat_index_t index;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_error(NAME, {"cannot write ", path});
      return;
    end
    if (writers.first(index) != 0) begin
      do if (writers[index][port]) $fdisplay(fd, "%08x %064x", {index, BEAT_SHIFT'(0)},
                                             memory[index]); while (writers.next(index) != 0);
    end
    $fclose(fd);
  endfunction

  // ==========================================================================
  // Read port
  // ==========================================================================

  // Bursts wait in order of their AR handshake. The head is returned beat by
  // beat once its latency has passed.
  typedef struct {
    logic [ADDR_W-1:0] address;
    int                beats;
    int                ready_cycle;
    bit                error;
  } read_burst_t;

  read_burst_t        read_bursts      [$];
  int                 read_beat_number;
  int                 read_latency;
  int                 draw_ar;
  int                 draw_r;
  logic        [31:0] draw_latency;
  logic               arready_q;
  logic               rvalid_q;
  logic               read_idle;

  // A reset of the manager abandons its bursts on the next edge. The
  // handshake outputs are gated at once, so nothing is taken in reset.
  always @(posedge clk) begin
    if (!read_rst_n) begin
      if (read_bursts.size() > 0)
        tb_note(NAME, $sformatf(
                "reset in cycle %0d abandons %0d read bursts", cycle, read_bursts.size()));
      read_bursts.delete();
      read_beat_number = 0;
      arready_q   <= 1'b0;
      rvalid_q    <= 1'b0;
      m_axi_rlast <= 1'b0;
      m_axi_rresp <= RESP_OKAY;
      m_axi_rdata <= '0;
    end else begin
      // Every draw is made every cycle, so the sequence does not depend on
      // how a simulator orders the operands of a condition.
      draw_ar = draw_percent(read_random);
      draw_r = draw_percent(read_random);
      draw_latency = next_random(read_random);

      // Beat taken
      if (m_axi_rvalid && m_axi_rready) begin
        if (read_beat_number == read_bursts[0].beats - 1) begin
          void'(read_bursts.pop_front());
          read_beat_number = 0;
        end else begin
          read_beat_number++;
        end
      end

      // Address taken
      if (m_axi_arvalid && m_axi_arready) begin
        read_latency = int'(config_in.latency_min);
        if (config_in.latency_max > config_in.latency_min)
          read_latency += int'(draw_latency %
                               (32'(config_in.latency_max) - 32'(config_in.latency_min) + 32'd1));
        read_bursts.push_back('{m_axi_araddr, int'(m_axi_arlen) + 1, cycle + read_latency,
                              in_ranges
                              (
                                  m_axi_araddr,
                                  config_in.read_error_count,
                                  config_in.read_error_low,
                                  config_in.read_error_high
                              )
                              });
        $fdisplay(read_log_fd, "%0d %08x %0d", cycle, m_axi_araddr, m_axi_arlen);
      end

      // Next beat, seen on the following edge
      if (!m_axi_rvalid || m_axi_rready) begin
        if (read_bursts.size() > 0 && read_bursts[0].ready_cycle <= cycle + 1 &&
            draw_r >= int'(config_in.stall_percent[MEM_R])) begin
          rvalid_q    <= 1'b1;
          m_axi_rlast <= read_beat_number == read_bursts[0].beats - 1;
          if (read_bursts[0].error) begin
            m_axi_rresp <= RESP_SLVERR;
            m_axi_rdata <= random_beat(read_random);
          end else begin
            m_axi_rresp <= RESP_OKAY;
            m_axi_rdata <= read_beat(
                read_bursts[0].address + ADDR_W'(read_beat_number * BEAT_BYTES)
            );
          end
        end else begin
          rvalid_q    <= 1'b0;
          m_axi_rlast <= 1'b0;
        end
      end

      arready_q <= draw_ar >= int'(config_in.stall_percent[MEM_AR]);
    end
    read_idle <= read_bursts.size() == 0;
  end

  assign m_axi_arready = arready_q && read_rst_n;
  assign m_axi_rvalid = rvalid_q && read_rst_n;
  assign m_axi_rid = '0;

  // ==========================================================================
  // Write ports
  // ==========================================================================

  // W data may arrive before its address, so a burst is opened by whichever
  // comes first. Both channels are in order, so bursts complete in order and
  // beats wait in one queue per port. A burst is stored once it has its
  // address and its last beat. A burst answered with an error is not stored.
  typedef struct {
    logic [ADDR_W-1:0] address;
    int                length;
    bit                has_address;
    int                beats;
    bit                data_done;
    logic [1:0]        resp;
  } write_burst_t;

  write_burst_t              write_bursts [WRITE_PORTS] [$];
  logic         [DATA_W-1:0] write_beats  [WRITE_PORTS] [$];
  logic         [STRB_W-1:0] write_strobes[WRITE_PORTS] [$];
  int                        write_cycles [WRITE_PORTS] [$];
  logic         [       1:0] responses    [WRITE_PORTS] [$];
  int                        address_index[WRITE_PORTS];
  int                        data_index   [WRITE_PORTS];

  function automatic void accept_address(int port);
    write_burst_t burst;
    if (address_index[port] == write_bursts[port].size()) begin
      burst = '{default: 0};
      write_bursts[port].push_back(burst);
    end
    burst = write_bursts[port][address_index[port]];
    burst.has_address = 1'b1;
    burst.address = m_axi_awaddr[port];
    burst.length = int'(m_axi_awlen[port]) + 1;
    burst.resp = in_ranges(
        m_axi_awaddr[port],
        config_in.write_error_count,
        config_in.write_error_low,
        config_in.write_error_high
    ) ? RESP_SLVERR : RESP_OKAY;
    if (burst.data_done && burst.beats != burst.length)
      protocol_error($sformatf(
                     "port %0d: burst at %08x had %0d beats before its address, awlen gives %0d",
                     port,
                     burst.address,
                     burst.beats,
                     burst.length
                     ));
    if (!burst.data_done && burst.beats >= burst.length)
      protocol_error($sformatf(
                     "port %0d: burst at %08x has %0d beats without wlast, awlen gives %0d",
                     port,
                     burst.address,
                     burst.beats,
                     burst.length
                     ));
    write_bursts[port][address_index[port]] = burst;
    address_index[port]++;
    $fdisplay(write_log_fd[port], "%0d %08x %0d", cycle, m_axi_awaddr[port], m_axi_awlen[port]);
  endfunction

  function automatic void accept_data(int port);
    write_burst_t burst;
    if (data_index[port] == write_bursts[port].size()) begin
      burst = '{default: 0};
      write_bursts[port].push_back(burst);
    end
    burst = write_bursts[port][data_index[port]];
    burst.beats++;
    write_beats[port].push_back(m_axi_wdata[port]);
    write_strobes[port].push_back(m_axi_wstrb[port]);
    write_cycles[port].push_back(cycle);
    if (burst.has_address && m_axi_wlast[port] != (burst.beats == burst.length))
      protocol_error($sformatf(
                     "port %0d: wlast %0d on beat %0d of a %0d-beat burst at %08x",
                     port,
                     m_axi_wlast[port],
                     burst.beats - 1,
                     burst.length,
                     burst.address
                     ));
    if (!burst.has_address && !m_axi_wlast[port] && burst.beats == MAX_BEATS)
      protocol_error($sformatf("port %0d: %0d W beats without wlast", port, MAX_BEATS));
    if (m_axi_wlast[port] || (burst.has_address && burst.beats == burst.length) ||
        burst.beats == MAX_BEATS)
      burst.data_done = 1'b1;
    write_bursts[port][data_index[port]] = burst;
    if (burst.data_done) data_index[port]++;
  endfunction

  // Stores every complete burst at the head of a port, oldest first
  function automatic void store_complete(int port);
    write_burst_t              burst;
    logic         [DATA_W-1:0] beat;
    logic         [STRB_W-1:0] strobe;
    int                        beat_cycle;
    beat_index_t               index;
    while (write_bursts[port].size() > 0 && write_bursts[port][0].has_address &&
           write_bursts[port][0].data_done) begin
      burst = write_bursts[port].pop_front();
      address_index[port]--;
      data_index[port]--;
      for (int i = 0; i < burst.beats; i++) begin
        beat       = write_beats[port].pop_front();
        strobe     = write_strobes[port].pop_front();
        beat_cycle = write_cycles[port].pop_front();
        index      = beat_index_t'((burst.address >> BEAT_SHIFT) + i);
        if (port == BEAT_LOG_PORT)
          $fdisplay(
              beat_log_fd,
              "%0d %08x %08x %064x %0x",
              beat_cycle,
              {
                index, BEAT_SHIFT'(0)
              },
              strobe,
              beat,
              burst.resp
          );
        if (burst.resp == RESP_OKAY && i < burst.length) begin
          memory[index] = merge_bytes(read_beat({index, BEAT_SHIFT'(0)}), beat, strobe);
          if (!writers.exists(index)) writers[index] = '0;
          writers[index][port] = 1'b1;
        end
      end
      responses[port].push_back(burst.resp);
    end
  endfunction

  function automatic void abandon(int port);
    if (write_bursts[port].size() > 0 || responses[port].size() > 0)
      tb_note(NAME, $sformatf(
              "reset in cycle %0d abandons %0d write bursts and %0d responses of port %0d",
              cycle,
              write_bursts[port].size(),
              responses[port].size(),
              port
              ));
    write_bursts[port].delete();
    write_beats[port].delete();
    write_strobes[port].delete();
    write_cycles[port].delete();
    responses[port].delete();
    address_index[port] = 0;
    data_index[port]    = 0;
  endfunction

  logic [WRITE_PORTS-1:0] awready_q;
  logic [WRITE_PORTS-1:0] wready_q;
  logic [WRITE_PORTS-1:0] bvalid_q;
  logic                   write_idle;
  int                     draw_aw;
  int                     draw_w;
  int                     draw_b;

  // Every port is served in one process, in port order, so bursts of two
  // managers that end in the same cycle are stored lower port first.
  always @(posedge clk) begin
    for (int port = 0; port < WRITE_PORTS; port++) begin
      if (!write_rst_n[port]) begin
        abandon(port);
        awready_q[port]   <= 1'b0;
        wready_q[port]    <= 1'b0;
        bvalid_q[port]    <= 1'b0;
        m_axi_bresp[port] <= RESP_OKAY;
      end else begin
        draw_aw = draw_percent(write_random);
        draw_w  = draw_percent(write_random);
        draw_b  = draw_percent(write_random);
        if (m_axi_awvalid[port] && m_axi_awready[port]) accept_address(port);
        if (m_axi_wvalid[port] && m_axi_wready[port]) accept_data(port);
        store_complete(port);

        if (m_axi_bvalid[port] && m_axi_bready[port]) begin
          $fdisplay(write_log_fd[port], "%0d B %0d", cycle, m_axi_bresp[port]);
          void'(responses[port].pop_front());
        end
        if (!m_axi_bvalid[port] || m_axi_bready[port]) begin
          if (responses[port].size() > 0 && draw_b >= int'(config_in.stall_percent[MEM_B])) begin
            bvalid_q[port]    <= 1'b1;
            m_axi_bresp[port] <= responses[port][0];
          end else begin
            bvalid_q[port]    <= 1'b0;
            m_axi_bresp[port] <= RESP_OKAY;
          end
        end

        awready_q[port] <= draw_aw >= int'(config_in.stall_percent[MEM_AW]);
        wready_q[port]  <= draw_w >= int'(config_in.stall_percent[MEM_W]);
      end
    end
    write_idle = 1'b1;
    for (int port = 0; port < WRITE_PORTS; port++)
    if (write_bursts[port].size() > 0 || responses[port].size() > 0) write_idle = 1'b0;
  end

  assign m_axi_awready = awready_q & write_rst_n;
  assign m_axi_wready = wready_q & write_rst_n;
  assign m_axi_bvalid = bvalid_q & write_rst_n;

  assign m_axi_bid = '0;

  // ==========================================================================
  // State
  // ==========================================================================

  assign idle = read_idle && write_idle && !m_axi_rvalid && m_axi_bvalid == '0;

  initial begin
    protocol_errors = 0;
    read_random     = seed_state(seed_plusarg(), 41);
    write_random    = seed_state(seed_plusarg(), 43);
    arready_q       = 1'b0;
    rvalid_q        = 1'b0;
    read_idle       = 1'b1;
    awready_q       = '0;
    wready_q        = '0;
    bvalid_q        = '0;
    write_idle      = 1'b1;
    read_log_fd     = open_run_file("axi_reads.log", NAME);
    for (int port = 0; port < WRITE_PORTS; port++)
    write_log_fd[port] =
        open_run_file(port == 0 ? "axi_writes.log" : $sformatf("axi_writes_%0d.log", port), NAME);
    if (BEAT_LOG_PORT >= 0) beat_log_fd = open_run_file("mem_writes.txt", NAME);
    if (LOAD_INIT) load_image({frame_case_dir(), "/mem_init.hex"});
  end

  always @(posedge end_of_test) begin
    if (read_bursts.size() > 0)
      protocol_error($sformatf("%0d read bursts open at the end", read_bursts.size()));
    for (int port = 0; port < WRITE_PORTS; port++)
    if (write_bursts[port].size() > 0 || responses[port].size() > 0)
      protocol_error($sformatf(
                     "port %0d: %0d write bursts and %0d responses open at the end",
                     port,
                     write_bursts[port].size(),
                     responses[port].size()
                     ));
    for (int port = 0; port < WRITE_PORTS; port++) begin
      dump_written({run_dir(), port == 0 ? "/mem_final.hex" : $sformatf("/mem_final_%0d.hex", port)
                   }, port);
      $fflush(write_log_fd[port]);
    end
    $fflush(read_log_fd);
    if (BEAT_LOG_PORT >= 0) $fflush(beat_log_fd);
  end

endmodule
