// ----------------------------------------------------------------------------
// tb_dsp_compensate.sv : compensator unit testbench
// ----------------------------------------------------------------------------

module tb_dsp_compensate
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter bit STEP3     = 1'b0,
    parameter bit NORMALIZE = 1'b0
);

  localparam int W_DATA = NORMALIZE ? W_COND : W_BE;
  localparam int FIT_FIELD = 9;

  // ==========================================================================
  // Harness and unit
  // ==========================================================================

  logic                                      clk;
  logic                                      rst_n;
  logic                                      be_en;
  hrs_coef_t     [N_SLOTS-1:0]               slot_coef;
  logic          [N_SLOTS-1:0][FIT_ID_W-1:0] slot_fit_id;
  logic                                      in_valid;
  logic          [N_LANES-1:0][2*W_DATA-1:0] in_data;
  hrs_block_sb_t                             in_sb;
  logic                                      out_valid;
  logic          [N_LANES-1:0][  2*W_BE-1:0] out_data;
  hrs_block_sb_t                             out_sb;

  tb_dsp_harness #(
      .N_LANES (N_LANES),
      .W_INPUT (W_DATA),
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

  hrs_compensate #(
      .N_LANES  (N_LANES),
      .W_IN     (W_DATA),
      .STEP3    (STEP3),
      .NORMALIZE(NORMALIZE)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_en         (be_en),
      .slot_coef     (slot_coef),
      .slot_fit_id   (slot_fit_id),
      .comp_in_valid (in_valid),
      .comp_in_data  (in_data),
      .comp_in_sb    (in_sb),
      .comp_out_valid(out_valid),
      .comp_out_data (out_data),
      .comp_out_sb   (out_sb)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int command;
    int slot;
    int field;
    logic [W_FD-1:0] value;

    slot_coef   = '0;
    slot_fit_id = '0;
    harness.start();

    for (command = harness.next_command(); command >= 0; command = harness.next_command()) begin
      if (command == 0) begin
        harness.send_sample();
      end else if (command == 1) begin
        harness.read_setting("slot", slot, field, value);
        if (field == FIT_FIELD) slot_fit_id[slot] = FIT_ID_W'(value);
        else slot_coef[slot][field] = value;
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

module tb_dsp_compensate_step1;
  tb_dsp_compensate #(
      .N_LANES  (2),
      .STEP3    (1'b0),
      .NORMALIZE(1'b1)
  ) tb ();
endmodule

module tb_dsp_compensate_step3;
  tb_dsp_compensate #(
      .N_LANES  (2),
      .STEP3    (1'b1),
      .NORMALIZE(1'b0)
  ) tb ();
endmodule

module tb_dsp_compensate_small;
  tb_dsp_compensate #(
      .N_LANES  (1),
      .STEP3    (1'b0),
      .NORMALIZE(1'b1)
  ) tb ();
endmodule
