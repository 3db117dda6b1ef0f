// ----------------------------------------------------------------------------
// hrs_apb_bfm.sv : APB4 manager running the host program
// ----------------------------------------------------------------------------

module hrs_apb_bfm
  import hrs_pkg::*;
  import hrs_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  int                    cycle,
    output logic                  apb_psel,
    output logic                  apb_penable,
    output logic                  apb_pwrite,
    output logic [APB_ADDR_W-1:0] apb_paddr,
    output logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [3:0]            apb_pstrb,
    output logic [2:0]            apb_pprot,
    input  logic [APB_DATA_W-1:0] apb_prdata,
    input  logic                  apb_pready,
    input  logic                  apb_pslverr,
    input  logic                  irq,
    output logic                  done
);

  localparam string NAME = "apb";

  // An access that waits longer than this is taken as hung
  localparam int MAX_WAIT_STATES = 32;

  // Table data registers, whose reads take one wait state
  localparam logic [APB_ADDR_W-1:0] WIN_DATA_ADDR   = 12'h074;
  localparam logic [APB_ADDR_W-1:0] BASIS_DATA_ADDR = 12'h07C;

  // Gap between the reads of a POLL, to keep the log short
  localparam int POLL_GAP = 8;

  localparam logic [31:0] APB_ADDR_MAX = (32'd1 << APB_ADDR_W) - 1;

  int          log_fd;
  int          released_edges;
  bit          pprot_nonzero;
  logic [31:0] pprot_state;
  logic        access_abandoned;
  int          access_end_cycle = -1000;

  // ==========================================================================
  // Reset age
  // ==========================================================================

  // Edges seen with rst_n high since the last release; the block is out of
  // reset once two have passed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_edges <= 0;
    else if (released_edges < 1000) released_edges <= released_edges + 1;
  end

  // ==========================================================================
  // Bus access
  // ==========================================================================

  // Called just after a rising edge; the setup phase is sampled on the next
  // edge and the task returns on the edge that completes the access.
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [APB_DATA_W-1:0] write_data, input logic [3:0] strobe,
                            input bit after_reset,
                            output logic [APB_DATA_W-1:0] read_data, output logic slave_error);
    int  waits;
    int  allowed_min;
    int  allowed_max;
    read_data        = '0;
    slave_error      = 1'b0;
    access_abandoned = 1'b0;
    waits            = 0;

    // Accesses are not placed back to back. Verilator does not keep the
    // order of two nonblocking writes to psel in one time step, so the idle
    // write of the last access must land first.
    if (access_end_cycle == cycle) @(posedge clk);

    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= address;
    apb_pwdata  <= write ? write_data : '0;
    apb_pstrb   <= write ? strobe : 4'h0;
    apb_pprot   <= next_pprot();
    @(posedge clk);
    apb_penable <= 1'b1;

    forever begin
      @(posedge clk);
      if (!rst_n) begin
        access_abandoned = 1'b1;
        break;
      end
      if (apb_pready === 1'b1) begin
        read_data   = apb_prdata;
        slave_error = apb_pslverr;
        if ($isunknown(apb_pslverr) || (!write && $isunknown(apb_prdata)))
          tb_error(NAME, $sformatf("unknown prdata or pslverr at address %03x", address));
        break;
      end
      if (apb_pready !== 1'b0)
        tb_error(NAME, $sformatf("pready unknown at cycle %0d", cycle));
      waits++;
      if (waits > MAX_WAIT_STATES) begin
        tb_error(NAME, $sformatf("access to %03x hung for %0d wait states", address, waits));
        access_abandoned = 1'b1;
        break;
      end
    end

    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    access_end_cycle = cycle;

    if (access_abandoned) begin
      $fdisplay(log_fd, "# %0d %s %03x abandoned", cycle, write ? "W" : "R", address);
      tb_note(NAME, $sformatf("access to %03x abandoned at cycle %0d", address, cycle));
      return;
    end

    $fdisplay(log_fd, "%0d %s %03x %08x %0d", cycle, write ? "W" : "R", address,
              write ? write_data : read_data, slave_error);

    // Register accesses take no wait state and table reads that are carried
    // out take one; a refused access takes none. The first access after a
    // reset is held until the block is out of reset.
    allowed_min = 0;
    allowed_max = 0;
    if (slave_error) begin
      allowed_max = 0;
    end else if (!write && address == WIN_DATA_ADDR) begin
      allowed_min = 1;
      allowed_max = 1;
    end else if (!write && address == BASIS_DATA_ADDR) begin
      allowed_max = 1;
    end
    if (after_reset) begin
      allowed_min = 1;
      allowed_max += 2;
    end
    if (waits < allowed_min || waits > allowed_max)
      tb_error(NAME, $sformatf("%s of %03x took %0d wait states, expected %0d to %0d",
                               write ? "W" : "R", address, waits, allowed_min, allowed_max));
  endtask

  // Protection value of the next access, zero unless the case asks for
  // non-zero values, which the block must ignore
  function automatic logic [2:0] next_pprot();
    logic [2:0] value;
    if (!pprot_nonzero) return 3'b000;
    value = 3'(next_random(pprot_state) % 32'd7 + 32'd1);
    return value;
  endfunction

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address,
                           input logic [APB_DATA_W-1:0] data, output logic slave_error);
    logic [APB_DATA_W-1:0] unused;
    apb_access(1'b1, address, data, 4'hF, 1'b0, unused, slave_error);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address,
                          output logic [APB_DATA_W-1:0] data, output logic slave_error);
    apb_access(1'b0, address, '0, 4'h0, 1'b0, data, slave_error);
  endtask

  // ==========================================================================
  // Host program
  // ==========================================================================

  // Waits until the block is out of reset with the next edge to spare
  task automatic wait_out_of_reset();
    while (!(rst_n && released_edges >= 2)) @(posedge clk);
  endtask

  // Returns on the edge before the first one with rst_n high after the next
  // release, so that the setup phase lands in that first cycle
  task automatic wait_first_after_reset();
    if (rst_n) @(negedge rst_n);
    @(posedge rst_n);
  endtask

  initial begin
    int                    fd;
    int                    line_number;
    int                    fields;
    int                    start_cycle;
    string                 line;
    string                 command;
    string                 marker;
    logic [APB_ADDR_W-1:0] address;
    logic [31:0]           address_wide;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] expected;
    logic [APB_DATA_W-1:0] mask;
    logic [3:0]            strobe;
    logic [APB_DATA_W-1:0] read_data;
    logic                  slave_error;
    longint                limit;
    int                    level;
    bit                    first;
    bit                    ended;
    bit                    matched;

    apb_psel       = 1'b0;
    apb_penable    = 1'b0;
    apb_pwrite     = 1'b0;
    apb_paddr      = '0;
    apb_pwdata     = '0;
    apb_pstrb      = 4'hF;
    apb_pprot      = 3'b000;
    done           = 1'b0;
    released_edges = 0;
    pprot_nonzero  = param_value("pprot_nonzero", 0, 1'b0, NAME) != 0;
    pprot_state    = seed_state(param_value("seed", 1, 1'b1, NAME), 23);
    ended          = 1'b0;
    log_fd         = open_run_file("apb_log.txt", NAME);
    fd             = open_case_file("apb.txt", 1'b0, NAME);
    line_number    = 0;

    @(posedge clk);
    while (fd != 0 && !ended && $fgets(line, fd) > 0) begin
      line_number++;
      if (skip_line(line)) continue;
      command = "";
      marker  = "";
      fields  = $sscanf(line, "%s", command);
      first   = 1'b0;

      case (command)
        "W", "WE", "R": begin
          fields = count_words(line);
          if (command == "R" && fields == 4)
            fields = $sscanf(line, "%s %h %h %h", command, address_wide, expected, mask);
          else if (command == "R" && fields == 5)
            fields = $sscanf(line, "%s %h %h %h %s", command, address_wide, expected, mask, marker);
          else if (command != "R" && fields == 3)
            fields = $sscanf(line, "%s %h %h", command, address_wide, data) + 1;
          else if (command != "R" && fields == 4)
            fields = $sscanf(line, "%s %h %h %s", command, address_wide, data, marker) + 1;
          else fields = 0;
          if (fields < 4 || (marker != "" && marker != "@first") ||
              (marker != "" && command == "WE")) begin
            tb_error(NAME, $sformatf("apb.txt line %0d cannot be parsed: %s", line_number,
                                     trim(line)));
            continue;
          end
          if (address_wide > APB_ADDR_MAX) begin
            tb_error(NAME, $sformatf("apb.txt line %0d: address %0x is past the map", line_number,
                                     address_wide));
            continue;
          end
          address = address_wide[APB_ADDR_W-1:0];
          first   = (marker == "@first");
          if (first) wait_first_after_reset();
          else wait_out_of_reset();
          if (command == "R") begin
            apb_access(1'b0, address, '0, 4'h0, first, read_data, slave_error);
            if (!access_abandoned && (slave_error || (read_data & mask) != expected))
              tb_error(NAME, $sformatf("line %0d: read %03x gave %08x pslverr %0d, expected %08x under mask %08x",
                                       line_number, address, read_data, slave_error,
                                       expected, mask));
          end else begin
            apb_access(1'b1, address, data, 4'hF, first, read_data, slave_error);
            if (!access_abandoned && slave_error != (command == "WE"))
              tb_error(NAME, $sformatf("line %0d: write %03x <- %08x gave pslverr %0d",
                                       line_number, address, data, slave_error));
          end
        end

        "WEP": begin
          if (count_words(line) != 4 ||
              $sscanf(line, "%s %h %h %h", command, address, data, strobe) != 4) begin
            tb_error(NAME, $sformatf("apb.txt line %0d cannot be parsed: %s", line_number,
                                     trim(line)));
            continue;
          end
          wait_out_of_reset();
          apb_access(1'b1, address, data, strobe, 1'b0, read_data, slave_error);
          if (!access_abandoned && !slave_error)
            tb_error(NAME, $sformatf("line %0d: write %03x <- %08x with pstrb %x gave no pslverr",
                                     line_number, address, data, strobe));
        end

        "RE", "D": begin
          if ($sscanf(line, "%s %h", command, address) != 2) begin
            tb_error(NAME, $sformatf("apb.txt line %0d cannot be parsed: %s", line_number,
                                     trim(line)));
            continue;
          end
          wait_out_of_reset();
          apb_read(address, read_data, slave_error);
          if (command == "RE" && !access_abandoned && !slave_error)
            tb_error(NAME, $sformatf("line %0d: read %03x gave no pslverr", line_number,
                                     address));
        end

        "WAITC": begin
          if ($sscanf(line, "%s %d", command, limit) != 2) begin
            tb_error(NAME, $sformatf("apb.txt line %0d cannot be parsed: %s", line_number,
                                     trim(line)));
            continue;
          end
          while (cycle + 1 < limit) @(posedge clk);
        end

        "POLL": begin
          if ($sscanf(line, "%s %h %h %h %d", command, address, mask, expected, limit) != 5)
          begin
            tb_error(NAME, $sformatf("apb.txt line %0d cannot be parsed: %s", line_number,
                                     trim(line)));
            continue;
          end
          start_cycle = cycle;
          matched     = 1'b0;
          while (!matched) begin
            wait_out_of_reset();
            apb_read(address, read_data, slave_error);
            if (!access_abandoned && slave_error)
              tb_error(NAME, $sformatf("line %0d: poll of %03x gave pslverr", line_number,
                                       address));
            matched = !access_abandoned && ((read_data & mask) == expected);
            if (!matched && cycle - start_cycle > limit) begin
              tb_error(NAME, $sformatf("line %0d: %03x & %08x did not reach %08x in %0d cycles (last %08x)",
                                       line_number, address, mask, expected, limit, read_data));
              break;
            end
            if (!matched) repeat (POLL_GAP) @(posedge clk);
          end
        end

        "IRQ": begin
          if ($sscanf(line, "%s %d %d", command, level, limit) != 3 || level > 1) begin
            tb_error(NAME, $sformatf("apb.txt line %0d cannot be parsed: %s", line_number,
                                     trim(line)));
            continue;
          end
          start_cycle = cycle;
          while (irq !== level[0]) begin
            if (cycle - start_cycle > limit) begin
              tb_error(NAME, $sformatf("line %0d: irq did not reach %0d in %0d cycles",
                                       line_number, level, limit));
              break;
            end
            @(posedge clk);
          end
        end

        "END": ended = 1'b1;

        default:
          tb_error(NAME, $sformatf("apb.txt line %0d has an unknown command: %s", line_number,
                                   trim(line)));
      endcase
    end

    if (fd != 0) begin
      $fclose(fd);
      if (!ended) tb_error(NAME, "apb.txt ends without END");
    end
    tb_note(NAME, $sformatf("program done at cycle %0d", cycle));
    $fflush(log_fd);
    done = 1'b1;
  end

endmodule
