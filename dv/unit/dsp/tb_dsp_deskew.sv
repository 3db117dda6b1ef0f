// ----------------------------------------------------------------------------
// tb_dsp_deskew.sv : deskew multiplier unit testbench
// ----------------------------------------------------------------------------

module tb_dsp_deskew
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter int LOG2_NMAX = 11
);

  // ==========================================================================
  // Harness and unit
  // ==========================================================================

  logic                                    clk;
  logic                                    rst_n;
  logic                                    be_en;
  logic signed   [N_SLOTS-1:0][W_CURV-1:0] slot_curvature;
  logic                                    in_valid;
  logic          [N_LANES-1:0][2*W_BE-1:0] in_data;
  hrs_block_sb_t                           in_sb;
  logic                                    out_valid;
  logic          [N_LANES-1:0][2*W_BE-1:0] out_data;
  hrs_block_sb_t                           out_sb;

  tb_dsp_harness #(
      .N_LANES (N_LANES),
      .W_INPUT (W_BE),
      .W_RESULT(W_BE)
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

  hrs_deskew #(
      .N_LANES  (N_LANES),
      .LOG2_NMAX(LOG2_NMAX)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_en         (be_en),
      .slot_curvature(slot_curvature),
      .dsk_in_valid  (in_valid),
      .dsk_in_data   (in_data),
      .dsk_in_sb     (in_sb),
      .dsk_out_valid (out_valid),
      .dsk_out_data  (out_data),
      .dsk_out_sb    (out_sb)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int command;
    int slot;
    int field;
    logic [W_FD-1:0] value;

    slot_curvature = '0;
    harness.start();

    for (command = harness.next_command(); command >= 0; command = harness.next_command()) begin
      if (command == 0) begin
        harness.send_sample();
      end else if (command == 1) begin
        harness.read_setting("slot", slot, field, value);
        if (field != 0) $fatal(1, "bad slot field %0d", field);
        slot_curvature[slot] = W_CURV'(value);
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

module tb_dsp_deskew_large;
  tb_dsp_deskew #(
      .N_LANES  (2),
      .LOG2_NMAX(11)
  ) tb ();
endmodule

module tb_dsp_deskew_small;
  tb_dsp_deskew #(
      .N_LANES  (1),
      .LOG2_NMAX(10)
  ) tb ();
endmodule
