// ----------------------------------------------------------------------------
// hrs_frame_host.sv : frame processor host running a case program
// ----------------------------------------------------------------------------

module hrs_frame_host
  import hrs_tb_pkg::*;
  import hrs_frame_tb_pkg::*;
#(
    parameter int      INITIAL_RESET = 16,
    parameter realtime PERIOD        = 3.125ns,
    // In a system run the range processor gives the completion strobes, and
    // range_done waits for its strobe of that frame
    parameter bit      SYSTEM        = 1'b0
) (
    input  logic               clk,
    input  int                 cycle,
    output logic               rst_n,
    output logic               apb_psel,
    output logic               apb_penable,
    output logic               apb_pwrite,
    output logic        [11:0] apb_paddr,
    output logic        [31:0] apb_pwdata,
    output logic        [ 3:0] apb_pstrb,
    output logic        [ 2:0] apb_pprot,
    input  logic        [31:0] apb_prdata,
    input  logic               apb_pready,
    input  logic               apb_pslverr,
    input  logic               irq,
    output logic               range_done_valid,
    output logic        [31:0] range_done_number,
    output logic               range_active,
    input  logic               system_done_valid,
    input  logic        [31:0] system_done_number,
    input  logic               system_rst_n,
    input  logic               system_active,
    output mem_config_t        mem_config,
    input  logic        [ 4:0] handshakes,
    output longint             max_cycles,
    output logic               done,
    input  logic               end_of_test
);

  timeunit 1ns; timeprecision 100fs;

  localparam string NAME = "host";

  // An access that waits longer than this is taken as hung
  localparam int MAX_WAIT_STATES = 32;

  // An access started within this many edges of a reset release may wait
  // for the block to leave reset. Every other access takes no wait state.
  localparam int RELEASE_WAITS = 3;

  localparam longint POLL_GAP = 8;
  localparam longint ARMED_RESET_CYCLES = 5;

  // Watchdog allowance of a command that has no cycle count of its own
  localparam longint COMMAND_CYCLES = 16;
  localparam longint WATCHDOG_MARGIN = 20000;

  // ==========================================================================
  // Program
  // ==========================================================================

  typedef struct {
    int    line_number;
    string words[$];
  } command_t;

  command_t program_lines[$];
  int       apb_log_fd;
  int       events_fd;
  int       drain_cycles;

  function automatic bit number_at(command_t command, int index, output longint unsigned value);
    if (index >= command.words.size() || !parse_number(command.words[index], value)) begin
      tb_error(NAME, $sformatf(
               "program.txt line %0d: word %0d is not a number", command.line_number, index + 1));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Arity and ranges of every command, checked before the run starts
  function automatic bit command_ok(command_t command);
    string           name;
    longint unsigned value;
    int              arity;
    name = command.words[0];
    case (name)
      "write", "range_done", "read", "idle", "range_active", "reset", "wait_irq", "expect_irq",
          "mark", "end", "poll", "reset_at", "mem_stalls", "read_latency", "read_error",
          "write_error", "range_wait":
      ;
      default: begin
        tb_error(NAME, $sformatf(
                 "program.txt line %0d: unknown command %s", command.line_number, name));
        return 1'b0;
      end
    endcase
    case (name)
      "end": arity = 0;
      "read", "idle", "range_done", "range_active", "reset", "mark", "wait_irq", "expect_irq",
          "range_wait":
      arity = 1;
      "poll": arity = 4;
      default: arity = 2;
    endcase
    if (command.words.size() != arity + 1) begin
      tb_error(NAME, $sformatf(
               "program.txt line %0d: %s takes %0d arguments", command.line_number, name, arity));
      return 1'b0;
    end
    for (int i = 1; i <= arity; i++) begin
      if (name == "mark" || name == "range_wait" || (name == "reset_at" && i == 1) ||
          (name == "mem_stalls" && i == 1))
        continue;
      if (!number_at(command, i, value)) return 1'b0;
    end
    case (name)
      "write", "read", "poll":
      if (!number_at(command, 1, value) || value > 64'hFFF) begin
        tb_error(NAME, $sformatf("program.txt line %0d: APB address past 0xFFF", command.line_number
                 ));
        return 1'b0;
      end
      "range_active", "expect_irq":
      if (!number_at(command, 1, value) || value > 1) begin
        tb_error(NAME, $sformatf("program.txt line %0d: level must be 0 or 1", command.line_number
                 ));
        return 1'b0;
      end
      "reset":
      if (!number_at(command, 1, value) || value < 1) begin
        tb_error(NAME, $sformatf("program.txt line %0d: reset of 0 cycles", command.line_number));
        return 1'b0;
      end
      "range_wait":
      if (!SYSTEM) begin
        tb_error(NAME, $sformatf(
                 "program.txt line %0d: range_wait needs the range processor", command.line_number
                 ));
        return 1'b0;
      end else if (command.words[1] != "fall" && command.words[1] != "release" &&
                   command.words[1] != "active") begin
        tb_error(NAME, $sformatf(
                 "program.txt line %0d: unknown range event %s",
                 command.line_number,
                 command.words[1]
                 ));
        return 1'b0;
      end
      "reset_at": begin
        if (channel_index(command.words[1]) < 0) begin
          tb_error(NAME, $sformatf(
                   "program.txt line %0d: unknown event %s", command.line_number, command.words[1]
                   ));
          return 1'b0;
        end
        if (!number_at(command, 2, value) || value < 1) begin
          tb_error(NAME, $sformatf(
                   "program.txt line %0d: event count must be 1 or more", command.line_number));
          return 1'b0;
        end
      end
      "mem_stalls": begin
        if (channel_index(command.words[1]) < 0) begin
          tb_error(NAME, $sformatf(
                   "program.txt line %0d: unknown channel %s", command.line_number, command.words[1]
                   ));
          return 1'b0;
        end
        if (!number_at(command, 2, value) || value > 100) begin
          tb_error(NAME, $sformatf("program.txt line %0d: stall above 100 %%", command.line_number
                   ));
          return 1'b0;
        end
      end
      "read_latency": begin
        longint unsigned high;
        if (!number_at(
                command, 1, value
            ) || !number_at(
                command, 2, high
            ) || value < 1 || high < value || high >= 64'(1 << MEM_LATENCY_W)) begin
          tb_error(NAME, $sformatf(
                   "program.txt line %0d: latency must be 1 <= MIN <= MAX", command.line_number));
          return 1'b0;
        end
      end
      "read_error", "write_error": begin
        longint unsigned high;
        if (!number_at(
                command, 1, value
            ) || !number_at(
                command, 2, high
            ) || high > 64'hFFFF_FFFF || value > high) begin
          tb_error(NAME, $sformatf(
                   "program.txt line %0d: error range must be LO <= HI < 2^32", command.line_number
                   ));
          return 1'b0;
        end
      end
      default: ;
    endcase
    return 1'b1;
  endfunction

  // Cycles the watchdog allows a command
  function automatic longint command_budget(command_t command);
    longint unsigned value;
    case (command.words[0])
      "idle": begin
        void'(parse_number(command.words[1], value));
        return longint'(value);
      end
      "reset", "wait_irq": begin
        void'(parse_number(command.words[1], value));
        return longint'(value) + COMMAND_CYCLES;
      end
      "poll": begin
        void'(parse_number(command.words[4], value));
        return longint'(value) + POLL_GAP + COMMAND_CYCLES;
      end
      "reset_at": return ARMED_RESET_CYCLES + COMMAND_CYCLES;
      default: return COMMAND_CYCLES;
    endcase
  endfunction

  function automatic void load_program();
    int       fd;
    int       line_number;
    string    line;
    command_t command;
    bit       ended;
    longint   budget;
    fd = $fopen({frame_case_dir(), "/program.txt"}, "r");
    if (fd == 0) begin
      tb_error(NAME, {"cannot open ", frame_case_dir(), "/program.txt"});
      return;
    end
    line_number = 0;
    ended       = 1'b0;
    budget      = WATCHDOG_MARGIN + longint'(drain_cycles) + longint'(INITIAL_RESET);
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      command.line_number = line_number;
      split_words(line, command.words);
      if (command.words.size() == 0) continue;
      if (ended) begin
        tb_error(NAME, $sformatf("program.txt line %0d follows end", line_number));
        continue;
      end
      if (!command_ok(command)) continue;
      budget += command_budget(command);
      if (command.words[0] == "end") ended = 1'b1;
      program_lines.push_back(command);
    end
    $fclose(fd);
    if (!ended) tb_error(NAME, "program.txt has no end");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = budget;
    tb_note(NAME, $sformatf("%0d commands, cycle limit %0d", program_lines.size(), max_cycles));
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Three sources pull rst_n low: the start of the run, the reset command and
  // an armed reset. Each falls at a random phase inside its cycle.
  logic        start_reset;
  logic        command_reset;
  logic        armed_reset;
  logic [31:0] phase_random;
  int          released_edges;

  assign rst_n = !(start_reset || command_reset || armed_reset);

  // A phase 0.1 ns to 3.0 ns after the edge, clear of the next one
  task automatic random_phase();
    #(PERIOD * real'(1 + next_random(phase_random) % 30) / 31.25);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_edges <= 0;
    else if (released_edges < 1000) released_edges <= released_edges + 1;
  end

  // ==========================================================================
  // Completion strobe
  // ==========================================================================

  // One process drives the strobe, between edges, so strobes asked for in
  // consecutive cycles stay apart in every simulator.
  logic [31:0] strobe_requests[$];

  always @(negedge clk) begin
    if (strobe_requests.size() > 0) begin
      range_done_valid  = 1'b1;
      range_done_number = strobe_requests.pop_front();
    end else begin
      range_done_valid = 1'b0;
    end
  end

  // ==========================================================================
  // Range processor strobes of a system run
  // ==========================================================================

  logic [31:0] strobes_seen[$];

  always @(posedge clk) if (system_done_valid === 1'b1) strobes_seen.push_back(system_done_number);

  function automatic bit take_strobe(logic [31:0] frame);
    foreach (strobes_seen[i]) begin
      if (strobes_seen[i] == frame) begin
        strobes_seen.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Range processor reset of a system run
  // ==========================================================================

  // Falls and rises of the range processor's rst_n, counted so that a wait
  // for a fall that came before the wait began returns at once. Simulators
  // differ in whether the start value counts as an edge, so the counts are
  // taken from their values when the program starts.
  int range_falls = 0;
  int range_rises = 0;
  int range_falls_taken = 0;
  int range_rises_start = 0;

  always @(negedge system_rst_n) range_falls++;
  always @(posedge system_rst_n) range_rises++;

  // ==========================================================================
  // Armed reset
  // ==========================================================================

  int armed_event;
  int armed_count;
  int armed_line;
  bit armed;

  always @(posedge clk) begin
    if (armed && rst_n && handshakes[armed_event]) begin
      armed_count--;
      if (armed_count == 0) begin
        armed = 1'b0;
        fork
          begin
            random_phase();
            tb_note(NAME, $sformatf("reset of program line %0d in cycle %0d", armed_line, cycle));
            armed_reset = 1'b1;
            repeat (int'(ARMED_RESET_CYCLES)) @(posedge clk);
            random_phase();
            armed_reset = 1'b0;
          end
        join_none
      end
    end
  end

  // ==========================================================================
  // APB
  // ==========================================================================

  int access_end_cycle = -1000;

  // Called after an edge, and returns on the edge that completes the access. An
  // access cut by a reset is logged as a comment and sets abandoned.
  task automatic apb_access(input logic write, input logic [11:0] address,
                            input logic [31:0] write_data, output logic [31:0] read_data,
                            output logic slave_error, output bit abandoned);
    int waits;
    int start_edges;
    read_data   = '0;
    slave_error = 1'b0;
    abandoned   = 1'b0;
    waits       = 0;

    // Accesses are not placed back to back. One simulator does not keep the
    // order of two nonblocking writes to psel in one time step.
    if (access_end_cycle == cycle) @(posedge clk);
    // The reset sources, not rst_n, whose assign has not moved yet in the
    // time step of a release
    while (start_reset || command_reset || armed_reset) @(posedge clk);
    start_edges = released_edges;

    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= address;
    apb_pwdata  <= write ? write_data : '0;
    apb_pstrb   <= write ? 4'hF : 4'h0;
    apb_pprot   <= 3'b000;
    @(posedge clk);
    apb_penable <= 1'b1;

    forever begin
      @(posedge clk);
      if (!rst_n) begin
        abandoned = 1'b1;
        break;
      end
      if (apb_pready === 1'b1) begin
        read_data   = apb_prdata;
        slave_error = apb_pslverr;
        if ($isunknown(apb_pslverr) || (!write && $isunknown(apb_prdata)))
          tb_error(NAME, $sformatf("unknown prdata or pslverr at address %03x", address));
        break;
      end
      if (apb_pready !== 1'b0) tb_error(NAME, $sformatf("pready unknown in cycle %0d", cycle));
      waits++;
      if (waits > MAX_WAIT_STATES) begin
        tb_error(NAME, $sformatf("access to %03x hung for %0d wait states", address, waits));
        abandoned = 1'b1;
        break;
      end
    end

    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    access_end_cycle = cycle;

    if (abandoned) begin
      $fdisplay(apb_log_fd, "# %s %03x abandoned in cycle %0d", write ? "write" : "read", address,
                cycle);
      tb_note(NAME, $sformatf("access to %03x abandoned in cycle %0d", address, cycle));
      return;
    end
    if (waits > (start_edges < RELEASE_WAITS ? RELEASE_WAITS : 0))
      tb_error(NAME, $sformatf(
               "%s of %03x took %0d wait states", write ? "write" : "read", address, waits));
  endtask

  function automatic void log_access(string kind, logic [11:0] address, logic [31:0] data,
                                     logic slave_error);
    $fdisplay(apb_log_fd, "%s %03x %08x %0d", kind, address, data, slave_error);
  endfunction

  // ==========================================================================
  // Commands
  // ==========================================================================

  // Settings change here and reach the memory between edges, so the next
  // edge sees them. Nonblocking writes of the settings in one time step
  // were seen to be applied out of order in one simulator.
  mem_config_t memory_settings;

  always @(negedge clk) mem_config = memory_settings;

  function automatic bit add_range(bit read, logic [31:0] low, logic [31:0] high);
    if (read) begin
      if (memory_settings.read_error_count == MEM_RANGE_COUNT_W'(MEM_RANGES)) return 1'b0;
      memory_settings.read_error_low[memory_settings.read_error_count]  = low;
      memory_settings.read_error_high[memory_settings.read_error_count] = high;
      memory_settings.read_error_count++;
    end else begin
      if (memory_settings.write_error_count == MEM_RANGE_COUNT_W'(MEM_RANGES)) return 1'b0;
      memory_settings.write_error_low[memory_settings.write_error_count]  = low;
      memory_settings.write_error_high[memory_settings.write_error_count] = high;
      memory_settings.write_error_count++;
    end
    return 1'b1;
  endfunction

  task automatic run_command(command_t command);
    longint unsigned        value       [4];
    logic            [31:0] read_data;
    logic                   slave_error;
    bit                     abandoned;
    int                     channel;
    int                     start_cycle;
    bit                     matched;
    for (int i = 1; i < command.words.size() && i <= 4; i++)
      void'(parse_number(command.words[i], value[i-1]));

    case (command.words[0])
      "write": begin
        apb_access(1'b1, value[0][11:0], value[1][31:0], read_data, slave_error, abandoned);
        if (!abandoned) log_access("write", value[0][11:0], value[1][31:0], slave_error);
      end

      "read": begin
        apb_access(1'b0, value[0][11:0], '0, read_data, slave_error, abandoned);
        if (!abandoned) log_access("read", value[0][11:0], read_data, slave_error);
      end

      "poll": begin
        start_cycle = cycle;
        matched     = 1'b0;
        forever begin
          apb_access(1'b0, value[0][11:0], '0, read_data, slave_error, abandoned);
          matched = !abandoned && (read_data & value[1][31:0]) == value[2][31:0];
          if (matched) break;
          if (cycle - start_cycle > int'(value[3])) begin
            tb_error(NAME, $sformatf(
                     "program.txt line %0d: %03x & %08x did not reach %08x in %0d cycles (last %08x)",
                     command.line_number,
                     value[0][11:0],
                     value[1][31:0],
                     value[2][31:0],
                     value[3],
                     read_data
                     ));
            break;
          end
          repeat (int'(POLL_GAP)) @(posedge clk);
        end
        if (matched) log_access("read", value[0][11:0], read_data, slave_error);
      end

      "idle": repeat (int'(value[0])) @(posedge clk);

      "range_done": begin
        if (SYSTEM) begin
          while (!take_strobe(value[0][31:0])) @(posedge clk);
        end else begin
          strobe_requests.push_back(value[0][31:0]);
          @(posedge clk);
        end
      end

      "range_active": range_active <= value[0][0];

      "range_wait": begin
        case (command.words[1])
          "fall": begin
            while (range_falls <= range_falls_taken) @(posedge clk);
            range_falls_taken++;
          end

          // Returns in the time step of the rise, so the next access has its
          // setup phase in the first cycle with the range rst_n high
          "release": begin
            if (range_rises - range_rises_start >= range_falls_taken)
              tb_error(NAME, $sformatf(
                       "program.txt line %0d: no range reset is in progress", command.line_number));
            else @(posedge system_rst_n);
          end

          default: while (system_active !== 1'b1) @(posedge clk);
        endcase
      end

      "reset": begin
        random_phase();
        command_reset = 1'b1;
        repeat (int'(value[0])) @(posedge clk);
        random_phase();
        command_reset = 1'b0;
      end

      "reset_at": begin
        if (armed)
          tb_error(NAME, $sformatf(
                   "program.txt line %0d arms a reset while line %0d is armed",
                   command.line_number,
                   armed_line
                   ));
        armed_event = channel_index(command.words[1]);
        armed_count = int'(value[1]);
        armed_line  = command.line_number;
        armed       = 1'b1;
      end

      "mem_stalls": begin
        channel = channel_index(command.words[1]);
        memory_settings.stall_percent[channel] = MEM_PERCENT_W'(value[1]);
      end

      "read_latency": begin
        memory_settings.latency_min = MEM_LATENCY_W'(value[0]);
        memory_settings.latency_max = MEM_LATENCY_W'(value[1]);
      end

      "read_error", "write_error": begin
        if (!add_range(command.words[0] == "read_error", value[0][31:0], value[1][31:0]))
          tb_error(NAME, $sformatf(
                   "program.txt line %0d: more than %0d error ranges of a kind",
                   command.line_number,
                   MEM_RANGES
                   ));
      end

      "mark": $fdisplay(events_fd, "mark %s %0d", command.words[1], cycle);

      "wait_irq": begin
        start_cycle = cycle;
        while (irq !== 1'b1) begin
          if (cycle - start_cycle > int'(value[0])) begin
            tb_error(
                NAME, $sformatf(
                "program.txt line %0d: irq stayed low for %0d cycles", command.line_number, value[0]
                ));
            break;
          end
          @(posedge clk);
        end
      end

      // Sampled inside the cycle, after the flops of the last edge have moved
      "expect_irq": begin
        #(PERIOD / 8);
        $fdisplay(apb_log_fd, "irq %0d", irq === 1'b1);
      end

      default: ;
    endcase
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    start_reset       = 1'b0;
    command_reset     = 1'b0;
    armed_reset       = 1'b0;
    armed             = 1'b0;
    apb_psel          = 1'b0;
    apb_penable       = 1'b0;
    apb_pwrite        = 1'b0;
    apb_paddr         = '0;
    apb_pwdata        = '0;
    apb_pstrb         = 4'h0;
    apb_pprot         = 3'b000;
    range_done_valid  = 1'b0;
    range_done_number = '0;
    range_active      = 1'b1;
    memory_settings   = MEM_CONFIG_DEFAULT;
    done              = 1'b0;
    phase_random      = seed_state(seed_plusarg(), 53);
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = DEFAULT_DRAIN;
    apb_log_fd = open_run_file("apb.log", NAME);
    events_fd  = open_run_file("events.log", NAME);
    load_program();

    // rst_n is high at time zero and falls one step later, so the block sees
    // a reset edge however its registers start.
    #(PERIOD / 100) start_reset = 1'b1;
    repeat (INITIAL_RESET) @(posedge clk);
    random_phase();
    start_reset = 1'b0;

    // The initial reset of the range processor is not one the program waits for
    range_falls_taken = 0;
    range_falls       = 0;
    range_rises_start = range_rises;
    foreach (program_lines[i]) begin
      if (error_count != 0) break;
      if (program_lines[i].words[0] == "end") break;
      run_command(program_lines[i]);
    end
    if (armed)
      tb_error(NAME, $sformatf("the reset armed on program line %0d never came", armed_line));
    tb_note(NAME, $sformatf("program done in cycle %0d", cycle));
    $fflush(apb_log_fd);
    done = 1'b1;
  end

  always @(posedge end_of_test) begin
    $fdisplay(events_fd, "end %0d", cycle);
    $fflush(events_fd);
    $fflush(apb_log_fd);
  end

endmodule
