// ----------------------------------------------------------------------------
// hrs_ref_delay.sv : reference lane open, close and settings delay
// ----------------------------------------------------------------------------

// The open and close must reach the extractor with the reference beats of
// their chirp. The beats take COND_LATENCY cycles through the conditioner,
// and the estimator events already lag the open and close by one cycle.
module hrs_ref_delay
  import hrs_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                timing_est_open,
    input  logic signed  [31:0] timing_est_open_step,
    input  logic         [ 7:0] timing_est_open_plaus,
    input  logic                timing_est_close,
    output logic                timing_ref_open,
    output logic                timing_ref_close,
    output hrs_profile_t        timing_ref_profile
);

  localparam int REF_DELAY = COND_LATENCY - 1;

  logic        [REF_DELAY:1]       timing_ref_open_d;
  logic        [REF_DELAY:1]       timing_ref_close_d;
  logic signed [REF_DELAY:1][31:0] timing_ref_step_d;
  logic        [REF_DELAY:1][ 7:0] timing_ref_plaus_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_ref_open_d  <= '0;
      timing_ref_close_d <= '0;
    end else begin
      timing_ref_open_d  <= {timing_ref_open_d[REF_DELAY-1:1], timing_est_open};
      timing_ref_close_d <= {timing_ref_close_d[REF_DELAY-1:1], timing_est_close};
    end
  end

  // Settings of the chirp, moved with its open
  always_ff @(posedge clk) begin
    if (timing_est_open) begin
      timing_ref_step_d[1]  <= timing_est_open_step;
      timing_ref_plaus_d[1] <= timing_est_open_plaus;
    end
    for (int stage = 2; stage <= REF_DELAY; stage++) begin
      if (timing_ref_open_d[stage-1]) begin
        timing_ref_step_d[stage]  <= timing_ref_step_d[stage-1];
        timing_ref_plaus_d[stage] <= timing_ref_plaus_d[stage-1];
      end
    end
  end

  always_comb begin
    timing_ref_profile             = '0;
    timing_ref_profile.ref_step    = timing_ref_step_d[REF_DELAY];
    timing_ref_profile.plaus_limit = timing_ref_plaus_d[REF_DELAY];
  end

  assign timing_ref_open  = timing_ref_open_d[REF_DELAY];
  assign timing_ref_close = timing_ref_close_d[REF_DELAY];

endmodule
