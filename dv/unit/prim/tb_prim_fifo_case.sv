// ----------------------------------------------------------------------------
// tb_prim_fifo_case.sv : random push and pop test of one hrs_fifo
// ----------------------------------------------------------------------------

module tb_prim_fifo_case #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 16,
    parameter int ALMOST_FULL = DEPTH - 2,
    parameter int SALT = 0,
    parameter int OPS = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // A word may take this many cycles to reach the head of a RAM-based FIFO
  localparam int MAX_HEAD_LATENCY = 4;

  logic               fifo_push;
  logic [  WIDTH-1:0] fifo_push_data;
  logic               fifo_full;
  logic               fifo_almost_full;
  logic               fifo_pop;
  logic [  WIDTH-1:0] fifo_pop_data;
  logic               fifo_empty;
  logic [COUNT_W-1:0] fifo_count;

  logic [  WIDTH-1:0] model            [$];
  int                 seed;
  int                 push_percent;
  int                 pop_percent;
  int                 empty_cycles;

  hrs_fifo #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .ALMOST_FULL(ALMOST_FULL)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (fifo_push),
      .fifo_push_data  (fifo_push_data),
      .fifo_full       (fifo_full),
      .fifo_almost_full(fifo_almost_full),
      .fifo_pop        (fifo_pop),
      .fifo_pop_data   (fifo_pop_data),
      .fifo_empty      (fifo_empty),
      .fifo_count      (fifo_count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic fail(input string text);
    errors++;
    if (errors <= 5) begin
      $error("%m: %s", text);
    end
  endtask

  // Outputs against the model
  task automatic check_outputs();
    if (fifo_count != COUNT_W'(model.size())) begin
      fail($sformatf("count %0d, model holds %0d", fifo_count, model.size()));
    end
    if (fifo_full != (model.size() == DEPTH)) begin
      fail($sformatf("full %b with %0d words", fifo_full, model.size()));
    end
    if (fifo_almost_full != (model.size() >= ALMOST_FULL)) begin
      fail($sformatf("almost full %b with %0d words", fifo_almost_full, model.size()));
    end
    if (!fifo_empty && model.size() == 0) begin
      fail("not empty with no words");
    end
    if (!fifo_empty && model.size() != 0 && fifo_pop_data !== model[0]) begin
      fail($sformatf("head %h, expected %h", fifo_pop_data, model[0]));
    end
    empty_cycles = fifo_empty && model.size() != 0 ? empty_cycles + 1 : 0;
    if (empty_cycles > MAX_HEAD_LATENCY) begin
      fail($sformatf("empty for %0d cycles while holding %0d words", empty_cycles, model.size()));
    end
  endtask

  initial begin
    errors = 0;
    done = 1'b0;
    empty_cycles = 0;
    fifo_push = 1'b0;
    fifo_pop = 1'b0;
    fifo_push_data = '0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed ^ SALT));
    end
    wait (!rst_n);
    wait (rst_n);

    // Bursts of changing push and pop rates fill and drain the FIFO
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      check_outputs();
      if (op % 200 == 0) begin
        push_percent = $urandom_range(10, 100);
        pop_percent  = $urandom_range(10, 100);
      end
      // A full FIFO takes a push in the cycle of a pop
      fifo_pop = !fifo_empty && $urandom_range(1, 100) <= pop_percent;
      fifo_push = (!fifo_full || fifo_pop) && $urandom_range(1, 100) <= push_percent;
      fifo_push_data = random_word();
      if (fifo_pop) begin
        void'(model.pop_front());
      end
      if (fifo_push) begin
        model.push_back(fifo_push_data);
      end
    end

    // Drain
    while (model.size() != 0) begin
      @(negedge clk);
      check_outputs();
      fifo_push = 1'b0;
      fifo_pop  = !fifo_empty;
      if (fifo_pop) begin
        void'(model.pop_front());
      end
    end
    @(negedge clk);
    fifo_pop = 1'b0;
    check_outputs();
    done = 1'b1;
  end

endmodule
