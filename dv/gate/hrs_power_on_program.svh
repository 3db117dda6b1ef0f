// ----------------------------------------------------------------------------
// hrs_power_on_program.svh : power-on checks and register program reader
// ----------------------------------------------------------------------------

// Included in the body of a power-on testbench, after its ports and the
// widths REG_ADDR_W, REG_DATA_W and WIDEST_W. The testbench supplies
// controls, control_text, at_reset_values, wait_limit, drive_idle and
// report_data_outputs.

// ============================================================================
// Timing
// ============================================================================

localparam realtime PERIOD = 3.125ns;
localparam int RESET_CYCLES = 16;
localparam int SETTLE_CYCLES = 2;
localparam int IDLE_CYCLES = 64;
localparam int MAX_CYCLES = 20000;
localparam int HUNG_WAITS = 32;
localparam int FIRST_WAITS_MIN = 1;
localparam int FIRST_WAITS_MAX = 3;

initial begin
  wait (clock_on);
  forever #(PERIOD / 2) clk = ~clk;
end

// ============================================================================
// Checks
// ============================================================================

int    errors = 0;
int    cycle = 0;
int    accesses = 0;
bit    checking = 1'b0;
bit    in_reset = 1'b0;
int    reset_edges = 0;
int    known_from = -1;
string phase = "start";

task automatic fail(input string text);
  $error("%s (cycle %0d, %s)", text, cycle, phase);
  errors++;
endtask

// The outputs are read a quarter period after every rising edge, with the
// inputs that were set at the falling edge before it.
always @(posedge clk) begin
  cycle++;
  if (in_reset) reset_edges++;
  #(PERIOD / 4);
  if (checking && in_reset && known_from < 0 && !$isunknown(controls())) known_from = reset_edges;
  if (checking && (!in_reset || reset_edges > SETTLE_CYCLES)) begin
    if ($isunknown(controls())) fail($sformatf("unknown control output: %s", control_text()));
    if (in_reset && !at_reset_values())
      fail($sformatf("output not at its reset value in reset: %s", control_text()));
  end
  if (cycle > MAX_CYCLES) begin
    $display("TEST FAILED: watchdog, cycle %0d passed %0d", cycle, MAX_CYCLES);
    $fatal(1, "watchdog");
  end
end

function automatic int unknown_bits(input logic [WIDEST_W-1:0] value);
  return $countbits(value, 1'bx, 1'bz);
endfunction

// ============================================================================
// Register access
// ============================================================================

task automatic apb_idle();
  apb_psel    = 1'b0;
  apb_penable = 1'b0;
  apb_pwrite  = 1'bx;
  apb_paddr   = 'x;
  apb_pwdata  = 'x;
  apb_pstrb   = 'x;
  apb_pprot   = 'x;
endtask

// One access. With first set, rst_n rises at the same falling edge as
// the setup phase, so the setup phase is the first cycle out of reset.
task automatic apb_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                          input logic [REG_DATA_W-1:0] data, input logic [REG_DATA_W-1:0] mask,
                          input bit first, input string name);
  int waits;
  @(negedge clk);
  if (first) begin
    rst_n    = 1'b1;
    in_reset = 1'b0;
  end
  apb_psel    = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite  = write;
  apb_paddr   = addr;
  apb_pwdata  = write ? data : 'x;
  apb_pstrb   = write ? 4'hf : 4'h0;
  apb_pprot   = 3'b000;
  @(negedge clk) apb_penable = 1'b1;
  waits = 0;
  forever begin
    #(PERIOD / 8);
    if (apb_pready === 1'b1) break;
    if (apb_pready !== 1'b0)
      fail($sformatf("pready %b in the access phase of %s", apb_pready, name));
    waits++;
    if (waits > HUNG_WAITS) begin
      fail($sformatf("access to %s hung", name));
      break;
    end
    @(negedge clk);
  end

  if (apb_pslverr !== 1'b0)
    fail($sformatf(
         "%s of %s (%h) ended with pslverr %b", write ? "write" : "read", name, addr, apb_pslverr
         ));
  if (!write && $isunknown(apb_prdata))
    fail($sformatf("read of %s (%h) returned unknown bits %h", name, addr, apb_prdata));
  else if (!write && (apb_prdata & mask) !== (data & mask))
    fail($sformatf(
         "read of %s (%h) returned %h, expected %h under mask %h",
         name,
         addr,
         apb_prdata,
         data,
         mask
         ));
  if (first)
    $display("NOTE: first access after a reset, to %s, took %0d wait states", name, waits);
  if (first && (waits < FIRST_WAITS_MIN || waits > FIRST_WAITS_MAX))
    fail($sformatf("first access, to %s, took %0d wait states", name, waits));
  if (!first && waits > wait_limit(write, addr))
    fail($sformatf("access to %s took %0d wait states", name, waits));
  accesses++;

  @(negedge clk) apb_idle();
endtask

// ============================================================================
// Program
// ============================================================================

// Register name from the comment that ends a program line
function automatic string label(input string line, input int line_number);
  int start;
  int stop;
  start = -1;
  for (int i = 0; i < line.len(); i++)
  if (line[i] == "#") begin
    start = i + 1;
    break;
  end
  if (start < 0) return $sformatf("line %0d", line_number);
  while (start < line.len() && line[start] == " ") start++;
  stop = line.len() - 1;
  while (stop >= start && line[stop] == " ") stop--;
  return line.substr(start, stop);
endfunction

task automatic run_program(input string path);
  int    fd;
  int    line_number;
  int    fields;
  int    length;
  string line;
  string op;
  string tail;
  string name;
  logic [REG_ADDR_W-1:0] addr;
  logic [REG_DATA_W-1:0] data;
  logic [REG_DATA_W-1:0] mask;

  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open program %s", path));
    return;
  end
  line_number = 0;
  while ($fgets(
      line, fd
  ) > 0) begin
    line_number++;
    if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
    if (line.len() < 2 || line[0] == "#") continue;
    op   = "";
    tail = "";
    void'($sscanf(line, "%s", op));
    name = label(line, line_number);
    case (op)
      "R": begin
        fields = $sscanf(line, "%s %h %h %h %s", op, addr, data, mask, tail);
        if (fields < 4) begin
          fail($sformatf("program line %0d cannot be parsed: %s", line_number, line));
          break;
        end
        apb_access(1'b0, addr, data, mask, tail == "@first", name);
      end
      "W": begin
        fields = $sscanf(line, "%s %h %h %s", op, addr, data, tail);
        if (fields < 3) begin
          fail($sformatf("program line %0d cannot be parsed: %s", line_number, line));
          break;
        end
        apb_access(1'b1, addr, data, '0, tail == "@first", name);
      end
      "RESET": begin
        if ($sscanf(line, "%s %d", op, length) != 2 || length < 1) begin
          fail($sformatf("program line %0d cannot be parsed: %s", line_number, line));
          break;
        end
        phase = "second reset";
        @(negedge clk);
        rst_n       = 1'b0;
        in_reset    = 1'b1;
        reset_edges = 0;
        repeat (length) @(negedge clk);
        phase = "after the second reset";
      end
      "END": begin
        $fclose(fd);
        return;
      end
      default: begin
        fail($sformatf("program line %0d has no known command: %s", line_number, line));
        break;
      end
    endcase
  end
  $fclose(fd);
  fail("program has no END line");
endtask

// ============================================================================
// Sequence
// ============================================================================

// Every flip-flop and RAM word starts unknown. Before the clock starts
// and reset is applied, some control output must read unknown, or the
// run would not start from an unknown state.
initial begin
  string path;

  rst_n = 1'b1;
  drive_idle();
  #(PERIOD / 4);
  if (!$isunknown(controls()))
    fail($sformatf("every control output is known before reset: %s", control_text()));
  $display("NOTE: before reset: %s", control_text());

  rst_n    = 1'b0;
  in_reset = 1'b1;
  checking = 1'b1;
  phase    = "reset from unknown state";
  #(PERIOD / 4);
  $display("NOTE: in reset, before the first clock edge: %s", control_text());
  clock_on = 1'b1;
  repeat (RESET_CYCLES) @(negedge clk);
  phase = "after reset";

  if (!$value$plusargs("program=%s", path)) fail("no +program=FILE");
  else run_program(path);

  phase = "idle";
  repeat (IDLE_CYCLES) @(negedge clk);

  // The data outputs are not checked, since no valid qualifies them here
  $display("NOTE: control outputs known from edge %0d of the first reset", known_from);
  $display("NOTE: %0d accesses", accesses);
  report_data_outputs();
  if (errors == 0) $display("TEST PASSED (cycle %0d)", cycle);
  else $display("TEST FAILED with %0d errors", errors);
  $finish;
end
