// ----------------------------------------------------------------------------
// hrs_ref_extract.sv : reference phase unwrapper and residual
// ----------------------------------------------------------------------------

module hrs_ref_extract
  import hrs_pkg::*;
#(
    parameter int MAG_FLOOR  = 512,
    parameter int MAG_WINDOW = 3,
    parameter int MAG_SHIFT  = 4,
    parameter int AVG_SHIFT  = 6
) (
    input  logic                           clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checker samples the reset in its disable conditions, which
    // counts as a synchronous use beside the asynchronous flop resets.
    input  logic                           rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                           ref_in_valid,
    input  hrs_cond_sample_t               ref_in_sample,
    input  logic                           ref_in_clip,
    // verilator lint_off UNUSEDSIGNAL
    // The tag and the profile are shared records, of which only the
    // reference fields are read here.
    input  hrs_beat_tag_t                  ref_in_tag,
    input  logic                           ref_in_open,
    input  logic                           ref_in_close,
    input  hrs_profile_t                   ref_in_profile,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           ref_out_valid,
    output logic             [INDEX_W-1:0] ref_out_index,
    output logic signed      [       31:0] ref_out_residual,
    output logic                           ref_out_implausible,
    output logic                           ref_out_done,
    output logic             [       15:0] ref_out_jumps,
    // The valid, index and done of the next cycle, for the estimator's
    // registered basis read
    output logic                           ref_out_early_valid,
    output logic             [INDEX_W-1:0] ref_out_early_index,
    output logic                           ref_out_early_done
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int CORDIC_LATENCY = 21;
  localparam int W_PH = 32;
  localparam int W_RES = 48;
  localparam int OUT_SHIFT = 8;
  localparam int W_ROUNDED = W_RES - OUT_SHIFT;
  localparam int W_HALF = W_RES / 2;
  localparam int W_COUNT = 16;
  localparam int W_MAG = 20;

  localparam logic [W_COUNT-1:0] COUNT_MAX = '1;
  localparam logic signed [W_ROUNDED-1:0] OUT_MAX = W_ROUNDED'(32'h7FFF_FFFF);

  typedef struct packed {
    logic               clip;
    logic [INDEX_W-1:0] index;
    logic signed [31:0] step;
    logic [7:0]         plaus;
  } ref_ctrl_t;

  // ==========================================================================
  // Phase and magnitude
  // ==========================================================================

  logic [23:0] phase_c;
  logic [W_MAG-1:0] magnitude_c;

  hrs_cordic_vec #(
      .LATENCY(CORDIC_LATENCY)
  ) u_cordic (
      .clk                 (clk),
      .rst_n               (rst_n),
      .en                  (1'b1),
      .cordic_in_sample    (ref_in_sample),
      .cordic_out_phase    (phase_c),
      .cordic_out_magnitude(magnitude_c)
  );

  // ==========================================================================
  // Control delay, matched to the CORDIC
  // ==========================================================================

  ref_ctrl_t ctrl_in;
  ref_ctrl_t ctrl_d  [CORDIC_LATENCY];
  logic      event_d [CORDIC_LATENCY] [3];

  assign ctrl_in.clip  = ref_in_clip;
  assign ctrl_in.index = ref_in_tag.index;
  assign ctrl_in.step  = ref_in_profile.ref_step;
  assign ctrl_in.plaus = ref_in_profile.plaus_limit;

  // Strobes carry a reset, the data fields do not
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < CORDIC_LATENCY; k++) begin
        event_d[k][0] <= 1'b0;
        event_d[k][1] <= 1'b0;
        event_d[k][2] <= 1'b0;
      end
    end else begin
      event_d[0][0] <= ref_in_valid && ref_in_tag.ref_valid;
      event_d[0][1] <= ref_in_open;
      event_d[0][2] <= ref_in_close;
      for (int k = 1; k < CORDIC_LATENCY; k++) begin
        event_d[k] <= event_d[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    ctrl_d[0] <= ctrl_in;
    for (int k = 1; k < CORDIC_LATENCY; k++) begin
      ctrl_d[k] <= ctrl_d[k-1];
    end
  end

  ref_ctrl_t ctrl_c;
  logic      sample_c;
  logic      open_c;
  logic      close_c;

  assign ctrl_c   = ctrl_d[CORDIC_LATENCY-1];
  assign sample_c = event_d[CORDIC_LATENCY-1][0];
  assign open_c   = event_d[CORDIC_LATENCY-1][1];
  assign close_c  = event_d[CORDIC_LATENCY-1][2];

  // ==========================================================================
  // Chirp settings and measured phase
  // ==========================================================================

  logic signed [31:0] step_hold;
  logic        [ 7:0] plaus_hold;
  logic signed [31:0] step_c;
  logic        [ 7:0] plaus_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_hold  <= '0;
      plaus_hold <= '0;
    end else if (open_c) begin
      step_hold  <= ctrl_c.step;
      plaus_hold <= ctrl_c.plaus;
    end
  end

  assign step_c  = open_c ? ctrl_c.step : step_hold;
  assign plaus_c = open_c ? ctrl_c.plaus : plaus_hold;

  logic               sample_s1;
  logic               open_s1;
  logic               close_s1;
  logic               usable_s1;
  logic [  W_MAG-1:0] magnitude_s1;
  logic [INDEX_W-1:0] index_s1;
  logic [   W_PH-1:0] meas_s1;
  logic [   W_PH-1:0] meas_window_s1;
  logic [   W_PH-1:0] step_s1;
  logic [        7:0] plaus_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s1 <= 1'b0;
      open_s1   <= 1'b0;
      close_s1  <= 1'b0;
    end else begin
      sample_s1 <= sample_c;
      open_s1   <= open_c;
      close_s1  <= close_c;
    end
  end

  always_ff @(posedge clk) begin
    usable_s1      <= (magnitude_c >= W_MAG'(MAG_FLOOR)) && !ctrl_c.clip;
    magnitude_s1   <= magnitude_c;
    index_s1       <= ctrl_c.index;
    meas_s1        <= {phase_c, 8'h00};
    meas_window_s1 <= {phase_c + {plaus_c, 16'h0000}, 8'h00};
    step_s1        <= step_c;
    plaus_s1       <= plaus_c;
  end

  // ==========================================================================
  // Unwrapper loop
  // ==========================================================================

  logic                      acquired;
  logic        [   W_PH-1:0] predict;
  logic        [   W_PH-1:0] increment;
  logic        [   W_PH-1:0] increment_used;
  logic                      good_last;
  logic        [   W_PH-1:0] deviation_last;
  logic        [W_COUNT-1:0] count;
  logic        [  W_MAG-1:0] level;

  logic                      acquired_eff;
  logic        [W_COUNT-1:0] count_eff;
  logic        [   W_PH-1:0] window_offset;
  logic                      in_window;
  logic        [    W_MAG:0] level_high;
  logic        [  W_MAG-1:0] level_low;
  logic                      near;
  logic signed [    W_MAG:0] level_error;
  logic        [  W_MAG-1:0] level_step;
  logic                      good;
  logic                      implausible;
  logic                      anchor;
  logic signed [   W_PH-1:0] deviation;
  logic        [W_COUNT-1:0] count_next;

  assign acquired_eff = acquired && !open_s1;
  assign count_eff = open_s1 ? '0 : count;

  // The window test is |meas - predict| <= limit, done as one subtraction
  // from meas + limit so that the loop holds a single carry chain.
  assign window_offset = meas_window_s1 - predict;
  assign in_window = plaus_s1[7] || (window_offset <= {plaus_s1[6:0], 25'h0});

  // Magnitude window around the average of good samples
  assign level_high = (W_MAG + 1)'(level) + (W_MAG + 1)'(level >> MAG_WINDOW);
  assign level_low = level - (level >> MAG_WINDOW);
  assign near = ((W_MAG + 1)'(magnitude_s1) <= level_high) && (magnitude_s1 >= level_low);
  assign level_error = $signed({1'b0, magnitude_s1}) - $signed({1'b0, level});
  assign level_step = W_MAG'(level_error >>> MAG_SHIFT);

  assign good = usable_s1 && near && in_window;
  assign deviation = meas_s1 - predict;

  assign anchor = sample_s1 && !acquired_eff && usable_s1;
  assign implausible = acquired_eff ? !good : !usable_s1;
  assign count_next = (sample_s1 && implausible && count_eff != COUNT_MAX) ? count_eff + 1'b1
      : count_eff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquired <= 1'b0;
      count    <= '0;
    end else begin
      if (sample_s1) begin
        acquired <= acquired_eff || usable_s1;
      end else if (open_s1) begin
        acquired <= 1'b0;
      end
      count <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (anchor) begin
      predict        <= meas_s1 + step_s1;
      increment      <= step_s1;
      increment_used <= step_s1;
      good_last      <= 1'b0;
      deviation_last <= '0;
      level          <= magnitude_s1;
    end else if (sample_s1 && acquired_eff) begin
      predict        <= good ? meas_s1 + increment : predict + increment;
      increment_used <= increment;
      increment      <= good_last ? increment + deviation_last : increment;
      good_last      <= good;
      deviation_last <= W_PH'(deviation >>> AVG_SHIFT);
      if (good) begin
        level <= level + level_step;
      end
    end
  end

  // ==========================================================================
  // Residual
  // ==========================================================================

  logic                      sample_s2;
  logic                      done_s2;
  logic                      zero_s2;
  logic                      good_s2;
  logic                      implausible_s2;
  logic        [INDEX_W-1:0] index_s2;
  logic signed [   W_PH-1:0] deviation_s2;
  logic        [   W_PH-1:0] used_s2;
  logic        [   W_PH-1:0] step_s2;
  logic        [W_COUNT-1:0] jumps_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s2 <= 1'b0;
      done_s2   <= 1'b0;
    end else begin
      sample_s2 <= sample_s1;
      done_s2   <= close_s1;
    end
  end

  // A close in the cycle of an open reports the count before the open
  always_ff @(posedge clk) begin
    zero_s2        <= !acquired_eff;
    good_s2        <= good;
    implausible_s2 <= implausible;
    index_s2       <= index_s1;
    deviation_s2   <= deviation;
    used_s2        <= increment_used;
    step_s2        <= step_s1;
    jumps_s2       <= open_s1 ? count : count_next;
  end

  logic                      sample_s3;
  logic                      done_s3;
  logic                      zero_s3;
  logic                      implausible_s3;
  logic        [INDEX_W-1:0] index_s3;
  logic signed [   W_PH-1:0] average_s3;
  logic signed [   W_PH-1:0] accepted_s3;
  logic        [W_COUNT-1:0] jumps_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s3 <= 1'b0;
      done_s3   <= 1'b0;
    end else begin
      sample_s3 <= sample_s2;
      done_s3   <= done_s2;
    end
  end

  always_ff @(posedge clk) begin
    zero_s3        <= zero_s2;
    implausible_s3 <= implausible_s2;
    index_s3       <= index_s2;
    average_s3     <= used_s2 - step_s2;
    accepted_s3    <= good_s2 ? deviation_s2 : '0;
    jumps_s3       <= jumps_s2;
  end

  logic                      sample_s4;
  logic                      done_s4;
  logic                      zero_s4;
  logic                      implausible_s4;
  logic        [INDEX_W-1:0] index_s4;
  logic signed [     W_PH:0] step_res_s4;
  logic        [W_COUNT-1:0] jumps_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s4 <= 1'b0;
      done_s4   <= 1'b0;
    end else begin
      sample_s4 <= sample_s3;
      done_s4   <= done_s3;
    end
  end

  always_ff @(posedge clk) begin
    zero_s4        <= zero_s3;
    implausible_s4 <= implausible_s3;
    index_s4       <= index_s3;
    step_res_s4    <= (W_PH + 1)'(average_s3) + (W_PH + 1)'(accepted_s3);
    jumps_s4       <= jumps_s3;
  end

  logic                      sample_s5;
  logic                      done_s5;
  logic                      implausible_s5;
  logic        [INDEX_W-1:0] index_s5;
  logic        [ W_HALF-1:0] residual_low;
  logic                      residual_carry;
  logic signed [ W_HALF-1:0] residual_high;
  logic        [W_COUNT-1:0] jumps_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s5 <= 1'b0;
      done_s5   <= 1'b0;
    end else begin
      sample_s5 <= sample_s4;
      done_s5   <= done_s4;
    end
  end

  // The step is sign-extended by replication. Verilator 5.052 zero-extends
  // the size cast W_RES'(step_res_s4) when the estimator is elaborated in the
  // same design, which made every residual of hrs_top large on that simulator.
  // The sum is kept as two halves with the low half's carry added to the
  // high half one sample later, so no add is wider than 25 bits. The value
  // is (high + carry) * 2^24 + low.
  logic [W_RES-1:0] step_wide_s4;

  assign step_wide_s4 = {{(W_RES - W_PH - 1) {step_res_s4[W_PH]}}, step_res_s4};

  always_ff @(posedge clk) begin
    if (sample_s4) begin
      if (zero_s4) begin
        residual_low   <= '0;
        residual_carry <= 1'b0;
        residual_high  <= '0;
      end else begin
        {residual_carry, residual_low} <= (W_HALF + 1)'(residual_low)
            + (W_HALF + 1)'(step_wide_s4[W_HALF-1:0]);
        residual_high <= residual_high + step_wide_s4[W_RES-1:W_HALF] + W_HALF'(residual_carry);
      end
    end
  end

  always_ff @(posedge clk) begin
    implausible_s5 <= implausible_s4;
    index_s5       <= index_s4;
    jumps_s5       <= jumps_s4;
  end

  // Whole sum, for the bound checker
  logic [W_RES-1:0] residual_value;

  assign residual_value = {residual_high + W_HALF'(residual_carry), residual_low};

  // ==========================================================================
  // Output rounding
  // ==========================================================================

  // Rounds (high + carry) * 2^24 + low by OUT_SHIFT bits
  function automatic logic signed [W_ROUNDED-1:0] round_residual(
      input logic signed [W_HALF-1:0] high, input logic carry, input logic [W_HALF-1:0] low);
    logic [W_HALF:0] low_rounded;
    logic signed [W_HALF-1:0] high_rounded;
    low_rounded  = (W_HALF + 1)'(low) + (W_HALF + 1)'(1 << (OUT_SHIFT - 1));
    high_rounded = high + W_HALF'(carry) + W_HALF'(low_rounded[W_HALF]);
    return {high_rounded, low_rounded[W_HALF-1:OUT_SHIFT]};
  endfunction

  logic                        sample_s6;
  logic                        done_s6;
  logic                        implausible_s6;
  logic        [  INDEX_W-1:0] index_s6;
  logic signed [W_ROUNDED-1:0] rounded_s6;
  logic        [  W_COUNT-1:0] jumps_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s6 <= 1'b0;
      done_s6   <= 1'b0;
    end else begin
      sample_s6 <= sample_s5;
      done_s6   <= done_s5;
    end
  end

  always_ff @(posedge clk) begin
    implausible_s6 <= implausible_s5;
    index_s6       <= index_s5;
    rounded_s6     <= round_residual(residual_high, residual_carry, residual_low);
    jumps_s6       <= jumps_s5;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_out_valid <= 1'b0;
      ref_out_done  <= 1'b0;
    end else begin
      ref_out_valid <= sample_s6;
      ref_out_done  <= done_s6;
    end
  end

  // The output registers only delay these by one cycle, so the stage-6
  // values are the outputs of the next cycle
  assign ref_out_early_valid = sample_s6;
  assign ref_out_early_index = index_s6;
  assign ref_out_early_done  = done_s6;

  always_ff @(posedge clk) begin
    ref_out_implausible <= implausible_s6;
    ref_out_index       <= index_s6;
    ref_out_jumps       <= jumps_s6;
    if (rounded_s6 > OUT_MAX) begin
      ref_out_residual <= 32'sh7FFF_FFFF;
    end else if (rounded_s6 < -OUT_MAX) begin
      ref_out_residual <= -32'sh7FFF_FFFF;
    end else begin
      ref_out_residual <= 32'(rounded_s6);
    end
  end

endmodule
