// ----------------------------------------------------------------------------
// hrs_condition.sv : DC removal, IQ matrix and gain per lane
// ----------------------------------------------------------------------------

// The reference lane inputs are left unused in a build without it
/* verilator lint_off UNUSEDSIGNAL */
module hrs_condition
  import hrs_pkg::*;
#(
    parameter bit HAS_REF = 1'b0
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              cond_in_valid,
    input  hrs_raw_sample_t  [COND_LANES-1:0]                 cond_in_data,
    input  logic             [COND_LANES-1:0]                 cond_in_clip,
    input  hrs_beat_tag_t                                     cond_in_tag,
    input  hrs_cond_cfg_t    [           1:0][COND_LANES-1:0] regs_cond_cfg,
    output logic                                              cond_out_valid,
    output hrs_cond_sample_t [  REF_LANE-1:0]                 cond_out_data,
    output logic             [  REF_LANE-1:0]                 cond_out_clip,
    output hrs_beat_tag_t                                     cond_out_tag,
    output logic                                              cond_ref_valid,
    output hrs_cond_sample_t                                  cond_ref_data,
    output logic                                              cond_ref_clip
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int USED_LANES = HAS_REF ? COND_LANES : REF_LANE;
  localparam int PROD_W = 2 * W_COND;
  localparam int SUM_W = PROD_W + 1;
  localparam int RND_W = SUM_W - 16;
  localparam int SHIFT_W = 4;
  localparam logic signed [W_COND-1:0] SAT_MAX = (W_COND)'((1 << (W_COND - 1)) - 1);
  localparam logic signed [W_COND-1:0] SAT_MIN = -SAT_MAX;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic signed [W_COND-1:0] dc_remove(input logic signed [W_IN-1:0] x,
                                                         input logic signed [W_DC-1:0] dc,
                                                         input logic [SHIFT_W-1:0] shift);
    logic signed [W_COND-1:0] offset;
    offset = W_COND'((dc + W_DC'(1 << 15)) >>> 16);
    if (shift == '0) begin
      return W_COND'(x);
    end
    return W_COND'(x) - offset;
  endfunction

  // The update (x * 2^16 - dc) >>> s is split as x * 2^(16-s) + ((~dc) >>> s)
  // plus a carry of one when the low s bits of dc are zero. This leaves a
  // single three-input add in the loop, and is exact for s in 1..15.
  function automatic logic signed [W_DC-1:0] dc_update(input logic signed [W_IN-1:0] x,
                                                       input logic signed [W_DC-1:0] dc,
                                                       input logic [SHIFT_W-1:0] shift);
    logic signed [W_DC-1:0] x_term;
    logic signed [W_DC-1:0] dc_term;
    logic        [    14:0] low_mask;
    logic                   carry;
    x_term   = W_DC'(x) <<< (5'd16 - 5'(shift));
    dc_term  = (~dc) >>> shift;
    low_mask = ~(15'h7fff << shift);
    carry    = (dc[14:0] & low_mask) == '0;
    if (shift == '0) begin
      return '0;
    end
    return dc + x_term + dc_term + W_DC'(carry);
  endfunction

  function automatic logic signed [W_COND-1:0] round_sat(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] rounded;
    logic signed [RND_W-1:0] shifted;
    rounded = sum + SUM_W'(1 << 15);
    shifted = RND_W'(rounded >>> 16);
    if (shifted > RND_W'(SAT_MAX)) begin
      return SAT_MAX;
    end else if (shifted < RND_W'(SAT_MIN)) begin
      return SAT_MIN;
    end
    return W_COND'(shifted);
  endfunction

  // ==========================================================================
  // Valid and tag pipeline
  // ==========================================================================

  localparam int STAGES = COND_LATENCY;

  logic          [STAGES:1] valid_s;
  hrs_beat_tag_t [STAGES:1] tag_s;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[STAGES-1:1], cond_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (cond_in_valid) begin
      tag_s[1] <= cond_in_tag;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (valid_s[stage-1]) begin
        tag_s[stage] <= tag_s[stage-1];
      end
    end
  end

  assign cond_out_valid = valid_s[STAGES];
  assign cond_out_tag   = tag_s[STAGES];

  // ==========================================================================
  // Lanes
  // ==========================================================================

  hrs_cond_sample_t [COND_LANES-1:0] lane_out_s6;
  logic             [COND_LANES-1:0] lane_clip_s6;

  for (genvar lane = 0; lane < COND_LANES; lane++) begin : g_lane
    if (lane < USED_LANES) begin : g_used
      localparam bit HAS_GAIN = lane != REF_LANE;

      hrs_raw_sample_t               x_s1;
      logic                          clip_s1;
      logic                          clip_s2;
      logic                          clip_s3;
      logic                          clip_s4;
      logic                          clip_s5;
      // The shift was taken a stage earlier
      /* verilator lint_off UNUSEDSIGNAL */
      hrs_cond_cfg_t                 cfg_iq_s2;
      /* verilator lint_on UNUSEDSIGNAL */
      logic signed     [ W_COEF-1:0] gain_re_s3;
      logic signed     [ W_COEF-1:0] gain_im_s3;
      // The reference lane has no gain step and leaves these unread
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed     [ W_COEF-1:0] gain_re_s4;
      logic signed     [ W_COEF-1:0] gain_im_s4;
      /* verilator lint_on UNUSEDSIGNAL */
      logic            [SHIFT_W-1:0] dc_shift_s1;
      logic signed     [   W_DC-1:0] dc_i_q;
      logic signed     [   W_DC-1:0] dc_q_q;
      logic signed     [   W_DC-1:0] dc_i_next;
      logic signed     [   W_DC-1:0] dc_q_next;
      logic signed     [ W_COND-1:0] y0_i_next;
      logic signed     [ W_COND-1:0] y0_q_next;
      logic signed     [ W_COND-1:0] y0_i_s2;
      logic signed     [ W_COND-1:0] y0_q_s2;
      logic signed     [ PROD_W-1:0] prod_ai_s3;
      logic signed     [ PROD_W-1:0] prod_bq_s3;
      logic signed     [ PROD_W-1:0] prod_ci_s3;
      logic signed     [ PROD_W-1:0] prod_dq_s3;
      logic signed     [ W_COND-1:0] y1_i_s4;
      logic signed     [ W_COND-1:0] y1_q_s4;

      // Stage s1: input register
      always_ff @(posedge clk) begin
        if (cond_in_valid) begin
          x_s1    <= cond_in_data[lane];
          clip_s1 <= cond_in_clip[lane];
        end
      end

      assign cfg_iq_s2   = regs_cond_cfg[tag_s[2].parity][lane];
      assign dc_shift_s1 = regs_cond_cfg[tag_s[1].parity][lane].dc_shift;

      // Stage s2: DC removal
      assign y0_i_next   = dc_remove(x_s1.i, dc_i_q, dc_shift_s1);
      assign y0_q_next   = dc_remove(x_s1.q, dc_q_q, dc_shift_s1);
      assign dc_i_next   = dc_update(x_s1.i, dc_i_q, dc_shift_s1);
      assign dc_q_next   = dc_update(x_s1.q, dc_q_q, dc_shift_s1);

      // A clipped sample leaves the state alone. DC_SHIFT of zero parks it
      // at zero.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dc_i_q <= '0;
          dc_q_q <= '0;
        end else if (valid_s[1] && (dc_shift_s1 == '0 || !clip_s1)) begin
          dc_i_q <= dc_i_next;
          dc_q_q <= dc_q_next;
        end
      end

      always_ff @(posedge clk) begin
        if (valid_s[1]) begin
          y0_i_s2 <= y0_i_next;
          y0_q_s2 <= y0_q_next;
          clip_s2 <= clip_s1;
        end
      end

      // Stage s3: IQ matrix products
      always_ff @(posedge clk) begin
        if (valid_s[2]) begin
          prod_ai_s3 <= cfg_iq_s2.a * y0_i_s2;
          prod_bq_s3 <= cfg_iq_s2.b * y0_q_s2;
          prod_ci_s3 <= cfg_iq_s2.c * y0_i_s2;
          prod_dq_s3 <= cfg_iq_s2.d * y0_q_s2;
          clip_s3    <= clip_s2;
        end
      end

      // The gain is taken with the matrix and carried along. A set can be
      // reloaded two cycles after a beat enters, when frame pulses come in
      // three consecutive cycles.
      always_ff @(posedge clk) begin
        if (valid_s[2]) begin
          gain_re_s3 <= cfg_iq_s2.gr;
          gain_im_s3 <= cfg_iq_s2.gi;
        end
        if (valid_s[3]) begin
          gain_re_s4 <= gain_re_s3;
          gain_im_s4 <= gain_im_s3;
        end
      end

      // Stage s4: IQ matrix sums
      always_ff @(posedge clk) begin
        if (valid_s[3]) begin
          y1_i_s4 <= round_sat(SUM_W'(prod_ai_s3) + SUM_W'(prod_bq_s3));
          y1_q_s4 <= round_sat(SUM_W'(prod_ci_s3) + SUM_W'(prod_dq_s3));
          clip_s4 <= clip_s3;
        end
      end

      if (HAS_GAIN) begin : g_gain
        logic signed [PROD_W-1:0] prod_ri_s5;
        logic signed [PROD_W-1:0] prod_iq_s5;
        logic signed [PROD_W-1:0] prod_rq_s5;
        logic signed [PROD_W-1:0] prod_ii_s5;

        // Stage s5: gain products
        always_ff @(posedge clk) begin
          if (valid_s[4]) begin
            prod_ri_s5 <= gain_re_s4 * y1_i_s4;
            prod_iq_s5 <= gain_im_s4 * y1_q_s4;
            prod_rq_s5 <= gain_re_s4 * y1_q_s4;
            prod_ii_s5 <= gain_im_s4 * y1_i_s4;
            clip_s5    <= clip_s4;
          end
        end

        // Stage s6: gain sums
        always_ff @(posedge clk) begin
          if (valid_s[5]) begin
            lane_out_s6[lane].i <= round_sat(SUM_W'(prod_ri_s5) - SUM_W'(prod_iq_s5));
            lane_out_s6[lane].q <= round_sat(SUM_W'(prod_rq_s5) + SUM_W'(prod_ii_s5));
            lane_clip_s6[lane]  <= clip_s5;
          end
        end
      end else begin : g_no_gain
        hrs_cond_sample_t y1_s5;

        // Reference lane: y1 delayed to the common latency
        always_ff @(posedge clk) begin
          if (valid_s[4]) begin
            y1_s5.i <= y1_i_s4;
            y1_s5.q <= y1_q_s4;
            clip_s5 <= clip_s4;
          end
        end

        always_ff @(posedge clk) begin
          if (valid_s[5]) begin
            lane_out_s6[lane]  <= y1_s5;
            lane_clip_s6[lane] <= clip_s5;
          end
        end
      end
    end else begin : g_unused
      assign lane_out_s6[lane]  = '0;
      assign lane_clip_s6[lane] = 1'b0;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign cond_out_data  = lane_out_s6[REF_LANE-1:0];
  assign cond_out_clip  = lane_clip_s6[REF_LANE-1:0];
  assign cond_ref_valid = HAS_REF & valid_s[STAGES] & tag_s[STAGES].ref_valid;
  assign cond_ref_data  = lane_out_s6[REF_LANE];
  assign cond_ref_clip  = lane_clip_s6[REF_LANE];

endmodule
