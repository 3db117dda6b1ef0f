// ----------------------------------------------------------------------------
// hrs_axi_mem.sv : AXI4 write subordinate with stalls and errors
// ----------------------------------------------------------------------------

module hrs_axi_mem
  import hrs_pkg::*;
  import hrs_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  int                    cycle,
    input  logic [AXI_ID_W-1:0]   m_axi_awid,
    input  logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input  logic [7:0]            m_axi_awlen,
    input  logic [2:0]            m_axi_awsize,
    input  logic [1:0]            m_axi_awburst,
    input  logic [3:0]            m_axi_awcache,
    input  logic [2:0]            m_axi_awprot,
    input  logic                  m_axi_awvalid,
    output logic                  m_axi_awready,
    input  logic [AXI_DATA_W-1:0] m_axi_wdata,
    input  logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input  logic                  m_axi_wlast,
    input  logic                  m_axi_wvalid,
    output logic                  m_axi_wready,
    output logic [AXI_ID_W-1:0]   m_axi_bid,
    output logic [1:0]            m_axi_bresp,
    output logic                  m_axi_bvalid,
    input  logic                  m_axi_bready,
    output logic                  idle,
    output int unsigned           protocol_errors,
    output int unsigned           bursts_done,
    input  logic                  end_of_test
);

  localparam string NAME = "axi memory";

  // The block promises at most this many bursts in flight
  localparam int MAX_OUTSTANDING = 8;
  localparam int MAX_BEATS       = 16;

  // ==========================================================================
  // Behaviour from mem.txt
  // ==========================================================================

  typedef struct {
    int start;
    int length;
  } hold_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] low;
    logic [AXI_ADDR_W-1:0] high;
    logic [1:0]            resp;
  } error_range_t;

  int           aw_stall_pct;
  int           w_stall_pct;
  int           b_stall_pct;
  bit           data_first;
  hold_t        holds  [$];
  error_range_t errors [$];
  logic [31:0]  random_state;
  int           log_fd;

  initial begin
    int                    fd;
    int                    line_number;
    int                    fields;
    string                 line;
    string                 keyword;
    int                    first_value;
    int                    second_value;
    int                    third_value;
    logic [AXI_ADDR_W-1:0] low;
    logic [AXI_ADDR_W-1:0] high;
    logic [1:0]            resp;

    aw_stall_pct    = 0;
    w_stall_pct     = 0;
    b_stall_pct     = 0;
    data_first      = 1'b0;
    protocol_errors = 0;
    bursts_done     = 0;
    random_state    = seed_state(param_value("seed", 1, 1'b1, NAME), 0);
    log_fd          = open_run_file("mem_writes.txt", NAME);
    fd              = open_case_file("mem.txt", 1'b0, NAME);
    line_number     = 0;
    if (fd != 0) begin
      while ($fgets(line, fd) > 0) begin
        line_number++;
        if (skip_line(line)) continue;
        void'($sscanf(line, "%s", keyword));
        case (keyword)
          "STALL":  fields = $sscanf(line, "%s %d %d %d", keyword, first_value, second_value,
                                     third_value);
          "HOLD":   fields = $sscanf(line, "%s %d %d", keyword, first_value, second_value) + 1;
          "DATA_FIRST": fields = $sscanf(line, "%s %d", keyword, first_value) + 2;
          "ERR":    fields = $sscanf(line, "%s %h %h %h", keyword, low, high, resp);
          default:  fields = 0;
        endcase
        if (fields != 4) begin
          tb_error(NAME, $sformatf("mem.txt line %0d cannot be parsed: %s", line_number,
                                   trim(line)));
          continue;
        end
        case (keyword)
          "STALL": begin
            aw_stall_pct = first_value;
            w_stall_pct  = second_value;
            b_stall_pct  = third_value;
          end
          "HOLD": holds.push_back('{first_value, second_value});
          "DATA_FIRST": data_first = first_value != 0;
          default: errors.push_back('{low, high, resp});
        endcase
      end
      $fclose(fd);
    end
    tb_note(NAME, $sformatf("stalls %0d/%0d/%0d %%, %0d holds, %0d error ranges%s", aw_stall_pct,
                            w_stall_pct, b_stall_pct, holds.size(), errors.size(),
                            data_first ? ", address after data" : ""));
  end

  function automatic bit in_hold(int at_cycle);
    foreach (holds[i])
      if (at_cycle >= holds[i].start && at_cycle < holds[i].start + holds[i].length) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [1:0] response_for(logic [AXI_ADDR_W-1:0] address);
    foreach (errors[i]) if (address >= errors[i].low && address <= errors[i].high)
      return errors[i].resp;
    return 2'b00;
  endfunction

  // ==========================================================================
  // Burst tracking
  // ==========================================================================

  // W data may come before its address, so a burst is opened by whichever
  // arrives first. Both channels are in order, so bursts complete in order.
  typedef struct {
    logic [AXI_ADDR_W-1:0] address;
    int                    length;
    bit                    has_address;
    int                    beats;
    bit                    data_done;
    bit                    logged;
    logic [1:0]            resp;
  } burst_t;

  typedef struct {
    int                    at_cycle;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strobe;
  } beat_t;

  burst_t bursts [$];
  beat_t  beats  [$];
  int     address_index;
  int     data_index;
  int     log_index;

  function automatic void protocol_error(string message);
    protocol_errors++;
    tb_error(NAME, $sformatf("cycle %0d: %s", cycle, message));
  endfunction

  function automatic void accept_address();
    burst_t burst;
    if (address_index == bursts.size()) begin
      burst = '{default: 0};
      bursts.push_back(burst);
    end
    burst             = bursts[address_index];
    burst.has_address = 1'b1;
    burst.address     = m_axi_awaddr;
    burst.length      = int'(m_axi_awlen) + 1;
    burst.resp        = response_for(m_axi_awaddr);
    if (burst.data_done && burst.beats != burst.length)
      protocol_error($sformatf("burst at %08x has %0d beats before its address, awlen gives %0d",
                               burst.address, burst.beats, burst.length));
    if (!burst.data_done && burst.beats >= burst.length) begin
      protocol_error($sformatf("burst at %08x has %0d beats without wlast, awlen gives %0d",
                               burst.address, burst.beats, burst.length));
      burst.data_done = 1'b1;
      data_index++;
    end
    bursts[address_index] = burst;
    address_index++;
    if (address_index > MAX_OUTSTANDING)
      protocol_error($sformatf("%0d bursts outstanding", address_index));
  endfunction

  function automatic void accept_data();
    burst_t burst;
    int     beat_number;
    if (data_index == bursts.size()) begin
      burst = '{default: 0};
      bursts.push_back(burst);
      if (bursts.size() > MAX_OUTSTANDING)
        protocol_error($sformatf("W data of burst %0d while %0d are outstanding",
                                 bursts.size(), bursts.size() - 1));
    end
    burst       = bursts[data_index];
    beat_number = burst.beats;
    burst.beats++;
    beats.push_back('{cycle, m_axi_wdata, m_axi_wstrb});
    if (burst.has_address) begin
      if (m_axi_wlast != (beat_number == burst.length - 1))
        protocol_error($sformatf("wlast %0d on beat %0d of a %0d-beat burst at %08x",
                                 m_axi_wlast, beat_number, burst.length, burst.address));
      if (beat_number == burst.length - 1) burst.data_done = 1'b1;
    end else if (m_axi_wlast) begin
      burst.data_done = 1'b1;
    end else if (burst.beats == MAX_BEATS) begin
      protocol_error($sformatf("%0d W beats without wlast", MAX_BEATS));
      burst.data_done = 1'b1;
    end
    bursts[data_index] = burst;
    if (burst.data_done) data_index++;
  endfunction

  // Logs complete bursts, oldest first
  function automatic void log_complete();
    beat_t beat;
    while (log_index < bursts.size() && bursts[log_index].has_address &&
           bursts[log_index].data_done) begin
      for (int i = 0; i < bursts[log_index].beats; i++) begin
        beat = beats.pop_front();
        $fdisplay(log_fd, "%0d %08x %08x %064x %0x", beat.at_cycle,
                  bursts[log_index].address + AXI_ADDR_W'(i * AXI_STRB_W), beat.strobe,
                  beat.data, bursts[log_index].resp);
      end
      bursts[log_index].logged = 1'b1;
      log_index++;
    end
  endfunction

  // ==========================================================================
  // Channels
  // ==========================================================================

  logic [31:0] draw_aw;
  logic [31:0] draw_w;
  logic [31:0] draw_b;

  // With DATA_FIRST the memory takes an address only once W data of that
  // burst has been offered, which AXI4 allows a subordinate to do
  int          addresses_taken;
  int          bursts_offered;
  bit          burst_offered;
  bit          address_allowed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (bursts.size() > log_index)
        tb_note(NAME, $sformatf("reset of cycle %0d abandons %0d bursts", cycle + 1,
                                bursts.size() - log_index));
      bursts.delete();
      beats.delete();
      addresses_taken = 0;
      bursts_offered  = 0;
      burst_offered   = 1'b0;
      address_index = 0;
      data_index    = 0;
      log_index     = 0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bresp   <= 2'b00;
      idle          <= 1'b1;
    end else begin
      if (m_axi_awvalid && m_axi_awready) accept_address();
      if (m_axi_wvalid && m_axi_wready) accept_data();
      log_complete();

      // Response of the oldest burst
      if (m_axi_bvalid && m_axi_bready) begin
        void'(bursts.pop_front());
        address_index--;
        data_index--;
        log_index--;
        bursts_done++;
      end

      draw_aw = next_random(random_state) % 100;
      draw_w  = next_random(random_state) % 100;
      draw_b  = next_random(random_state) % 100;

      if (!m_axi_bvalid || m_axi_bready) begin
        if (bursts.size() > 0 && bursts[0].logged && draw_b >= b_stall_pct) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= bursts[0].resp;
        end else begin
          m_axi_bvalid <= 1'b0;
          m_axi_bresp  <= 2'b00;
        end
      end

      // Address gate of DATA_FIRST
      if (m_axi_awvalid && m_axi_awready) addresses_taken++;
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
        bursts_offered++;
        burst_offered = 1'b0;
      end else if (m_axi_wvalid) begin
        burst_offered = 1'b1;
      end
      address_allowed = !data_first || bursts_offered + int'(burst_offered) > addresses_taken;

      idle          <= bursts.size() == 0;
      m_axi_awready <= !in_hold(cycle + 1) && draw_aw >= aw_stall_pct && address_allowed;
      m_axi_wready  <= !in_hold(cycle + 1) && draw_w >= w_stall_pct;
    end
  end

  initial begin
    m_axi_awready = 1'b0;
    m_axi_wready  = 1'b0;
    m_axi_bvalid  = 1'b0;
    m_axi_bresp   = 2'b00;
    address_index = 0;
    data_index    = 0;
    log_index     = 0;
    idle          = 1'b1;
  end

  // Write response ID, which the block must ignore. A case can ask for a
  // non-zero value that changes every cycle.
  bit          bid_nonzero;
  logic [31:0] bid_state;

  initial begin
    bid_nonzero = param_value("bid_nonzero", 0, 1'b0, NAME) != 0;
    bid_state   = seed_state(param_value("seed", 1, 1'b1, NAME), 29);
    m_axi_bid   = '0;
  end

  always @(posedge clk) begin
    if (bid_nonzero)
      m_axi_bid <= AXI_ID_W'(next_random(bid_state) % ((32'd1 << AXI_ID_W) - 32'd1) + 32'd1);
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  always @(posedge end_of_test) begin
    if (bursts.size() > 0)
      protocol_error($sformatf("%0d bursts still open at the end (%0d with address, %0d with all data)",
                               bursts.size(), address_index, data_index));
    $fflush(log_fd);
  end

endmodule
