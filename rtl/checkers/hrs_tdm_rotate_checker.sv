// ----------------------------------------------------------------------------
// hrs_tdm_rotate_checker.sv : TDM rotation latency, sideband and pass-through
// ----------------------------------------------------------------------------

module hrs_tdm_rotate_checker
  import hrs_frame_pkg::*;
#(
    parameter int N_LANES = 2,
    parameter int LATENCY = 30
) (
    input logic                                        clk,
    input logic                                        rst_n,
    // Only the mode of each copy is read
    /* verilator lint_off UNUSEDSIGNAL */
    input hrs_job_run_t [JOB_COPIES-1:0]               job_run,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                        cell_dop_en,
    input logic                                        fft_rotate_valid,
    input logic         [   N_LANES-1:0][2*W_DOUT-1:0] fft_rotate_data,
    input hrs_dop_sb_t                                 fft_rotate_sb,
    input logic                                        rotate_cell_valid,
    input logic         [   N_LANES-1:0][2*W_DOUT-1:0] rotate_cell_data,
    input hrs_dop_sb_t                                 rotate_cell_sb,
    input logic                                        sum_valid,
    input logic         [LOG2_NDMAX-1:0]               sum_bin,
    input logic         [ ND_LOG2_W-1:0]               sum_log2nd
);

  logic clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  // ==========================================================================
  // Reference delay line, one entry per advance
  // ==========================================================================

  typedef struct packed {
    logic                             valid;
    logic                             tdm;
    hrs_dop_sb_t                      sb;
    logic [N_LANES-1:0][2*W_DOUT-1:0] data;
  } advance_t;

  advance_t model_line     [LATENCY];
  int       model_advances;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LATENCY; k++) begin
        model_line[k] <= '0;
      end
      model_advances <= 0;
    end else if (cell_dop_en) begin
      model_line[0].valid <= fft_rotate_valid;
      model_line[0].tdm   <= job_run[fft_rotate_sb.copy].mode == MODE_TDM;
      model_line[0].sb    <= fft_rotate_sb;
      model_line[0].data  <= fft_rotate_data;
      for (int k = 1; k < LATENCY; k++) begin
        model_line[k] <= model_line[k-1];
      end
      if (model_advances < LATENCY) begin
        model_advances <= model_advances + 1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rotate_cell_valid == model_line[LATENCY-1].valid)
  else $error("%m: output valid %0d, input valid %0d advances earlier", rotate_cell_valid, LATENCY);

  sideband_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rotate_cell_valid |-> rotate_cell_sb == model_line[LATENCY-1].sb)
  else $error("%m: sideband changed on its way through the rotation");

  pass_through_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rotate_cell_valid && !model_line[LATENCY-1].tdm |->
      rotate_cell_data == model_line[LATENCY-1].data)
  else $error("%m: word of a plain or DDMA bin changed");

  outputs_on_advance_a :
  assert property (@(posedge clk) disable iff (!rst_n) clocked && !$past(
      cell_dop_en
  ) && $past(
      rst_n
  ) |-> $stable(
      rotate_cell_valid
  ) && $stable(
      rotate_cell_data
  ) && $stable(
      rotate_cell_sb
  ))
  else $error("%m: output changed without an advance");

  valid_low_in_reset_a :
  assert property (@(posedge clk) clocked && !rst_n |-> !rotate_cell_valid)
  else $error("%m: output valid in reset");

  // A block starts on its first bin, so no bin count reaches N_D
  bin_in_block_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_dop_en && sum_valid |-> 32'(sum_bin) < (32'd1 << sum_log2nd))
  else $error("%m: bin %0d of a block of 2^%0d points", sum_bin, sum_log2nd);

endmodule

bind hrs_tdm_rotate hrs_tdm_rotate_checker #(
    .N_LANES(N_LANES),
    .LATENCY(LATENCY)
) rotate_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_run          (job_run),
    .cell_dop_en      (cell_dop_en),
    .fft_rotate_valid (fft_rotate_valid),
    .fft_rotate_data  (fft_rotate_data),
    .fft_rotate_sb    (fft_rotate_sb),
    .rotate_cell_valid(rotate_cell_valid),
    .rotate_cell_data (rotate_cell_data),
    .rotate_cell_sb   (rotate_cell_sb),
    .sum_valid        (valid_s[3]),
    .sum_bin          (bin_next),
    .sum_log2nd       (log2nd_s3)
);
