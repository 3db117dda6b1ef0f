// ----------------------------------------------------------------------------
// tb_dsp_bin_select.sv : bin selection unit testbench
// ----------------------------------------------------------------------------

module tb_dsp_bin_select
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter int LOG2_NMAX = 11
);

  // ==========================================================================
  // Harness and unit
  // ==========================================================================

  logic                                      clk;
  logic                                      rst_n;
  logic                                      be_en;
  logic          [N_SLOTS-1:0][ INDEX_W-1:0] slot_bin_first;
  logic          [N_SLOTS-1:0][SAMPLE_W-1:0] slot_bin_count;
  logic                                      in_valid;
  logic          [N_LANES-1:0][ 2*W_OUT-1:0] in_data;
  hrs_block_sb_t                             in_sb;
  logic                                      out_valid;
  logic          [N_LANES-1:0][ 2*W_OUT-1:0] out_data;
  hrs_block_sb_t                             out_sb;
  logic          [INDEX_W-1:0]               out_bin;

  tb_dsp_harness #(
      .N_LANES (N_LANES),
      .W_INPUT (W_OUT),
      .W_RESULT(W_OUT),
      .W_BIN   (INDEX_W)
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
      .out_bin  (out_bin)
  );

  hrs_bin_select #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_en         (be_en),
      .slot_bin_first(slot_bin_first),
      .slot_bin_count(slot_bin_count),
      .bs_in_valid   (in_valid),
      .bs_in_data    (in_data),
      .bs_in_sb      (in_sb),
      .bs_out_valid  (out_valid),
      .bs_out_data   (out_data),
      .bs_out_sb     (out_sb),
      .bs_out_bin    (out_bin)
  );

  // ==========================================================================
  // Stalls at block edges
  // ==========================================================================

  // A first beat held by a stall, once with the previous block's last beat
  // still in stage 1, and a stall between blocks must each occur.
  int stalled_first = 0;
  int stalled_edge = 0;
  int stalled_gap = 0;

  always @(posedge clk) begin
    if (rst_n && !be_en) begin
      if (in_valid && in_sb.first) begin
        stalled_first++;
        if (dut.valid_s1) stalled_edge++;
      end
      if (!in_valid && harness.sent > 0) stalled_gap++;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int command;
    int slot;
    int field;
    logic [W_FD-1:0] value;

    slot_bin_first <= '0;
    slot_bin_count <= '0;
    harness.start();

    // A slot entry is written after the edge that took the beat before it,
    // so that the unit sees the old entry at that edge. An entry may change
    // inside a block.
    for (command = harness.next_command(); command >= 0; command = harness.next_command()) begin
      if (command == 0) begin
        harness.send_sample();
      end else if (command == 1) begin
        harness.read_setting("slot", slot, field, value);
        if (field == 0) begin
          slot_bin_first[slot] <= INDEX_W'(value);
        end else begin
          slot_bin_count[slot] <= SAMPLE_W'(value);
        end
      end else begin
        $fatal(1, "unknown command %0d", command);
      end
    end
    $display("stalls: %0d on a first beat, %0d of them behind a last beat, %0d between blocks",
             stalled_first, stalled_edge, stalled_gap);
    if (stalled_first == 0 || stalled_edge == 0 || stalled_gap == 0) begin
      harness.fail("a stall at a block edge never occurred");
    end
    harness.conclude();
  end

endmodule

// ============================================================================
// Configurations
// ============================================================================

module tb_dsp_bin_select_large;
  tb_dsp_bin_select #(
      .N_LANES  (2),
      .LOG2_NMAX(11)
  ) tb ();
endmodule

module tb_dsp_bin_select_small;
  tb_dsp_bin_select #(
      .N_LANES  (1),
      .LOG2_NMAX(10)
  ) tb ();
endmodule
