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
  localparam int SUM_W = 2 * W_COND + 1;
  localparam int RND_W = SUM_W - 16;
  localparam int SHIFT_W = 4;
  localparam logic signed [W_COND-1:0] SAT_MAX = (W_COND)'((1 << (W_COND - 1)) - 1);
  localparam logic signed [W_COND-1:0] SAT_MIN = -SAT_MAX;

  // Coefficients are split into a signed upper and an unsigned lower part
  localparam int SPLIT = W_COEF / 2;
  localparam int PART_W = W_COND + SPLIT;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1 << 15);

  // Split of the DC state
  localparam int DC_SPLIT = 17;
  localparam int DC_HIGH_W = W_DC - DC_SPLIT;
  localparam int DC_LOW_W = DC_SPLIT + 2;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // The DC state is kept as dc = high * 2^17 + low, where low is a signed
  // 19-bit word whose upper two bits (-2 to 1) are a carry not yet added into
  // high. Both parts advance from the old state alone, so the one-cycle loop
  // holds two short sums instead of a 34-bit one. The state lies between its
  // old value and x * 2^16, so it stays within 2^31 and high never wraps.
  typedef struct packed {
    logic signed [DC_HIGH_W-1:0] high;
    logic signed [DC_LOW_W-1:0]  low;
  } dc_state_t;

  // x - rnd(dc, 16) = x - 2 * (high + carry) - low[16] - low[15]
  function automatic logic signed [W_COND-1:0] dc_remove(
      input logic signed [W_IN-1:0] x, input dc_state_t dc, input logic [SHIFT_W-1:0] shift);
    if (shift == '0) begin
      return W_COND'(x);
    end
    return W_COND'(x) - W_COND'({dc.high, 1'b0}) - W_COND'($signed(
        {dc.low[DC_LOW_W-1:DC_SPLIT], 1'b0}
    )) - W_COND'(dc.low[DC_SPLIT-1]) - W_COND'(dc.low[DC_SPLIT-2]);
  endfunction

  // dc + ((x * 2^16 - dc) >>> s) for s in 1..15, part by part. With
  // dc = a * 2^17 + l, a = high + carry and l in 0..2^17-1, the update is
  // a * 2^17 - a * 2^(17-s) + x * 2^(16-s) + l - ceil(l / 2^s), and each
  // shifted word splits exactly at bit 17. {high, l} is shifted as one word,
  // whose lower part holds the bits shifted out of high beside l >> s.
  function automatic dc_state_t dc_update(input logic signed [W_IN-1:0] x, input dc_state_t dc,
                                          input logic [SHIFT_W-1:0] shift);
    logic signed [         1:0] carry;
    logic        [DC_SPLIT-1:0] low_bits;
    logic        [DC_SPLIT-1:0] low_mask;
    logic signed [    W_DC-1:0] state_word;
    logic signed [DC_LOW_W-1:0] carry_word;
    logic signed [    W_DC-1:0] x_word;
    dc_state_t                  next;

    carry = dc.low[DC_LOW_W-1:DC_SPLIT];
    low_bits = dc.low[DC_SPLIT-1:0];
    low_mask = ~({DC_SPLIT{1'b1}} << shift);
    state_word = $signed({dc.high, low_bits}) >>> shift;
    carry_word = $signed({carry, DC_SPLIT'(0)}) >>> shift;
    x_word = (W_DC'(x) <<< 16) >>> shift;

    next.high = dc.high + DC_HIGH_W'(carry) - state_word[W_DC-1:DC_SPLIT] -
        DC_HIGH_W'($signed(carry_word[DC_LOW_W-1:DC_SPLIT])) + x_word[W_DC-1:DC_SPLIT];
    next.low = DC_LOW_W'(low_bits) + DC_LOW_W'(x_word[DC_SPLIT-1:0]) -
        DC_LOW_W'(state_word[DC_SPLIT-1:0]) - DC_LOW_W'(carry_word[DC_SPLIT-1:0]) -
        DC_LOW_W'((low_bits & low_mask) != '0);

    if (shift == '0) begin
      return '0;
    end
    return next;
  endfunction

  function automatic logic signed [W_COND-1:0] round_sat(input logic signed [SUM_W-1:0] rounded);
    logic signed [RND_W-1:0] shifted;
    shifted = RND_W'(rounded >>> 16);
    if (shifted > RND_W'(SAT_MAX)) begin
      return SAT_MAX;
    end else if (shifted < RND_W'(SAT_MIN)) begin
      return SAT_MIN;
    end
    return W_COND'(shifted);
  endfunction

  // Signed upper and unsigned lower part of a coefficient
  function automatic logic signed [W_COEF-SPLIT-1:0] coef_high(
      input logic [W_COEF-SPLIT-1:0] coef_bits);
    return coef_bits;
  endfunction

  function automatic logic signed [SPLIT:0] coef_low(input logic [SPLIT-1:0] coef_bits);
    return {1'b0, coef_bits};
  endfunction

  // Upper part of a negated coefficient, one bit wider
  function automatic logic signed [W_COEF-SPLIT:0] coef_neg_high(
      input logic [W_COEF-SPLIT:0] coef_bits);
    return coef_bits;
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
      hrs_cond_cfg_t                 cfg_s1;
      // The shift is read in s1 only
      /* verilator lint_off UNUSEDSIGNAL */
      hrs_cond_cfg_t                 cfg_s2;
      /* verilator lint_on UNUSEDSIGNAL */
      logic signed     [ W_COEF-1:0] gain_re_s3;
      logic signed     [ W_COEF-1:0] gain_im_s3;
      // The reference lane has no gain step and leaves these unread
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed     [ W_COEF-1:0] gain_re_s4;
      logic signed     [   W_COEF:0] gain_re_neg_s4;
      logic signed     [   W_COEF:0] gain_im_neg_s4;
      logic signed     [ W_COEF-1:0] gain_im_s4;
      /* verilator lint_on UNUSEDSIGNAL */
      logic            [SHIFT_W-1:0] dc_shift_s1;
      dc_state_t                     dc_i_q;
      dc_state_t                     dc_q_q;
      dc_state_t                     dc_i_next;
      dc_state_t                     dc_q_next;
      logic signed     [ W_COND-1:0] y0_i_next;
      logic signed     [ W_COND-1:0] y0_q_next;
      logic signed     [ W_COND-1:0] y0_i_s2;
      logic signed     [ W_COND-1:0] y0_q_s2;
      logic signed     [ PART_W-1:0] prod_ai_high_s3;
      logic signed     [ PART_W-1:0] prod_ai_low_s3;
      logic signed     [ PART_W-1:0] prod_bq_high_s3;
      logic signed     [ PART_W-1:0] prod_bq_low_s3;
      logic signed     [ PART_W-1:0] prod_ci_high_s3;
      logic signed     [ PART_W-1:0] prod_ci_low_s3;
      logic signed     [ PART_W-1:0] prod_dq_high_s3;
      logic signed     [ PART_W-1:0] prod_dq_low_s3;
      logic signed     [ W_COND-1:0] y1_i_s4;
      logic signed     [ W_COND-1:0] y1_q_s4;

      // Stage s1: input register
      always_ff @(posedge clk) begin
        if (cond_in_valid) begin
          x_s1    <= cond_in_data[lane];
          clip_s1 <= cond_in_clip[lane];
        end
      end

      assign cfg_s1      = regs_cond_cfg[tag_s[1].parity][lane];
      assign dc_shift_s1 = cfg_s1.dc_shift;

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

      // The matrix and gain are read in s1 with the shift. A set is reloaded
      // at the end of a cycle whose beats take its parity, and not again
      // until two frame pulses later, so s1 sees the values s2 would see.
      always_ff @(posedge clk) begin
        if (valid_s[1]) begin
          y0_i_s2 <= y0_i_next;
          y0_q_s2 <= y0_q_next;
          clip_s2 <= clip_s1;
          cfg_s2  <= cfg_s1;
        end
      end

      // Stage s3: IQ matrix partial products
      always_ff @(posedge clk) begin
        if (valid_s[2]) begin
          prod_ai_high_s3 <= y0_i_s2 * coef_high(cfg_s2.a[W_COEF-1:SPLIT]);
          prod_ai_low_s3  <= y0_i_s2 * coef_low(cfg_s2.a[SPLIT-1:0]);
          prod_bq_high_s3 <= y0_q_s2 * coef_high(cfg_s2.b[W_COEF-1:SPLIT]);
          prod_bq_low_s3  <= y0_q_s2 * coef_low(cfg_s2.b[SPLIT-1:0]);
          prod_ci_high_s3 <= y0_i_s2 * coef_high(cfg_s2.c[W_COEF-1:SPLIT]);
          prod_ci_low_s3  <= y0_i_s2 * coef_low(cfg_s2.c[SPLIT-1:0]);
          prod_dq_high_s3 <= y0_q_s2 * coef_high(cfg_s2.d[W_COEF-1:SPLIT]);
          prod_dq_low_s3  <= y0_q_s2 * coef_low(cfg_s2.d[SPLIT-1:0]);
          clip_s3         <= clip_s2;
          gain_re_s3      <= cfg_s2.gr;
          gain_im_s3      <= cfg_s2.gi;
        end
      end

      // Stage s4: IQ matrix sums
      always_ff @(posedge clk) begin
        if (valid_s[3]) begin
          y1_i_s4 <= round_sat(
              (SUM_W'(prod_ai_high_s3) <<< SPLIT) + (SUM_W'(prod_bq_high_s3) <<< SPLIT)
              + SUM_W'(prod_ai_low_s3) + SUM_W'(prod_bq_low_s3) + HALF
          );
          y1_q_s4 <= round_sat(
              (SUM_W'(prod_ci_high_s3) <<< SPLIT) + (SUM_W'(prod_dq_high_s3) <<< SPLIT)
              + SUM_W'(prod_ci_low_s3) + SUM_W'(prod_dq_low_s3) + HALF
          );
          clip_s4 <= clip_s3;
          gain_re_s4 <= gain_re_s3;
          gain_im_s4 <= gain_im_s3;
          gain_re_neg_s4 <= -(W_COEF + 1)'(gain_re_s3);
          gain_im_neg_s4 <= -(W_COEF + 1)'(gain_im_s3);
        end
      end

      if (HAS_GAIN) begin : g_gain
        logic signed [PART_W-1:0] prod_ri_high_s5;
        logic signed [PART_W-1:0] prod_ri_low_s5;
        logic signed [  PART_W:0] prod_iq_high_s5;
        logic signed [PART_W-1:0] prod_iq_low_s5;
        logic signed [  PART_W:0] prod_rq_high_s5;
        logic signed [PART_W-1:0] prod_rq_low_s5;
        logic signed [PART_W-1:0] prod_ii_high_s5;
        logic signed [PART_W-1:0] prod_ii_low_s5;

        // Stage s5: gain partial products. The q-sample products take -GR and
        // -GI, so that each coefficient register feeds one sample. Synthesis
        // joins registers of equal value, so plain copies would not split
        // the load.
        always_ff @(posedge clk) begin
          if (valid_s[4]) begin
            prod_ri_high_s5 <= y1_i_s4 * coef_high(gain_re_s4[W_COEF-1:SPLIT]);
            prod_ri_low_s5  <= y1_i_s4 * coef_low(gain_re_s4[SPLIT-1:0]);
            prod_iq_high_s5 <= y1_q_s4 * coef_neg_high(gain_im_neg_s4[W_COEF:SPLIT]);
            prod_iq_low_s5  <= y1_q_s4 * coef_low(gain_im_neg_s4[SPLIT-1:0]);
            prod_rq_high_s5 <= y1_q_s4 * coef_neg_high(gain_re_neg_s4[W_COEF:SPLIT]);
            prod_rq_low_s5  <= y1_q_s4 * coef_low(gain_re_neg_s4[SPLIT-1:0]);
            prod_ii_high_s5 <= y1_i_s4 * coef_high(gain_im_s4[W_COEF-1:SPLIT]);
            prod_ii_low_s5  <= y1_i_s4 * coef_low(gain_im_s4[SPLIT-1:0]);
            clip_s5         <= clip_s4;
          end
        end

        // Stage s6: gain sums
        always_ff @(posedge clk) begin
          if (valid_s[5]) begin
            lane_out_s6[lane].i <= round_sat(
                (SUM_W'(prod_ri_high_s5) <<< SPLIT)
                + (SUM_W'(prod_iq_high_s5) <<< SPLIT) + SUM_W'(prod_ri_low_s5)
                + SUM_W'(prod_iq_low_s5) + HALF
            );
            lane_out_s6[lane].q <= round_sat(
                - (SUM_W'(prod_rq_high_s5) <<< SPLIT)
                + (SUM_W'(prod_ii_high_s5) <<< SPLIT) - SUM_W'(prod_rq_low_s5)
                + SUM_W'(prod_ii_low_s5) + HALF
            );
            lane_clip_s6[lane] <= clip_s5;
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
