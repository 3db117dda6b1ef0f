// ----------------------------------------------------------------------------
// tb_dsp_window.sv : window unit testbench
// ----------------------------------------------------------------------------

module tb_dsp_window
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter int LOG2_NMAX = 11
);

  // ==========================================================================
  // Harness and unit
  // ==========================================================================

  logic                                       clk;
  logic                                       rst_n;
  logic                                       be_en;
  logic          [  N_SLOTS-1:0]              slot_window_bank;
  logic signed   [  N_SLOTS-1:0][  W_EXP-1:0] slot_exp_chirp;
  logic                                       host_en = 1'b0;
  logic                                       host_we = 1'b0;
  logic                                       host_bank = 1'b0;
  logic          [LOG2_NMAX-1:0]              host_addr = '0;
  logic          [  W_WCOEF-1:0]              host_wdata = '0;
  logic          [  W_WCOEF-1:0]              host_rdata;
  logic          [          1:0]              bank_busy = 2'b00;
  logic                                       in_valid;
  logic          [  N_LANES-1:0][ 2*W_BE-1:0] in_data;
  hrs_block_sb_t                              in_sb;
  logic                                       out_valid;
  logic          [  N_LANES-1:0][2*W_WIN-1:0] out_data;
  hrs_block_sb_t                              out_sb;

  tb_dsp_harness #(
      .N_LANES (N_LANES),
      .W_INPUT (W_BE),
      .W_RESULT(W_WIN)
  ) harness (
      .clk      (clk),
      .rst_n    (rst_n),
      .be_en    (be_en),
      .in_valid (in_valid),
      .in_data  (in_data),
      .in_sb    (in_sb),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_sb   (out_sb),
      .out_bin  (1'b0)
  );

  hrs_window #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .be_en           (be_en),
      .slot_window_bank(slot_window_bank),
      .slot_exp_chirp  (slot_exp_chirp),
      .win_in_valid    (in_valid),
      .win_in_data     (in_data),
      .win_in_sb       (in_sb),
      .win_out_valid   (out_valid),
      .win_out_data    (out_data),
      .win_out_sb      (out_sb),
      .win_host_en     (host_en),
      .win_host_we     (host_we),
      .win_host_bank   (host_bank),
      .win_host_addr   (host_addr),
      .win_host_wdata  (host_wdata),
      .win_host_rdata  (host_rdata),
      .win_bank_busy   (bank_busy)
  );

  // ==========================================================================
  // Host port
  // ==========================================================================

  // Host accesses run beside the chirp stream, in file order
  typedef struct {
    bit write;
    int bank;
    int addr;
    int value;
  } host_op_t;

  host_op_t host_queue         [$];
  bit       host_active = 1'b0;

  initial begin
    host_op_t op;
    forever begin
      wait (host_queue.size() != 0);
      host_active = 1'b1;
      op = host_queue.pop_front();
      host_access(op.write, op.bank, op.addr, op.value);
      host_active = 1'b0;
    end
  end

  task automatic host_access(input bit write, input int bank, input int addr, input int value);
    @(negedge clk);
    host_en    = 1'b1;
    host_we    = write;
    host_bank  = 1'(bank);
    host_addr  = LOG2_NMAX'(addr);
    host_wdata = W_WCOEF'(value);
    @(negedge clk);
    host_en = 1'b0;
    host_we = 1'b0;
    if (!write && host_rdata != W_WCOEF'(value)) begin
      harness.fail($sformatf(
                   "host read of bank %0d at %0d: %h, expected %h", bank, addr, host_rdata, value));
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int command;
    int slot;
    int field;
    logic [W_FD-1:0] value;

    slot_window_bank = '0;
    slot_exp_chirp   = '0;
    harness.start();

    for (command = harness.next_command(); command >= 0; command = harness.next_command()) begin
      if (command == 0) begin
        harness.send_sample();
      end else if (command == 1) begin
        harness.read_setting("slot", slot, field, value);
        if (field == 0) begin
          slot_window_bank[slot] = value[0];
        end else begin
          slot_exp_chirp[slot] = W_EXP'(value);
        end
      end else if (command == 2 || command == 3) begin
        harness.read_setting("host", slot, field, value);
        host_queue.push_back('{command == 2, slot, field, int'(value)});
      end else if (command == 4) begin
        if ($fscanf(harness.stim_file, "%h", value) != 1) $fatal(1, "bad busy line");
        harness.idle();
        wait (host_queue.size() == 0 && !host_active);
        @(negedge clk);
        bank_busy = 2'(value);
      end else begin
        $fatal(1, "unknown command %0d", command);
      end
    end
    harness.conclude();
  end

endmodule

// ============================================================================
// Configurations
// ============================================================================

module tb_dsp_window_large;
  tb_dsp_window #(
      .N_LANES  (2),
      .LOG2_NMAX(11)
  ) tb ();
endmodule

module tb_dsp_window_small;
  tb_dsp_window #(
      .N_LANES  (1),
      .LOG2_NMAX(10)
  ) tb ();
endmodule
