// ----------------------------------------------------------------------------
// hrs_rotate.sv : complex rotation of one lane by (c, s)
// ----------------------------------------------------------------------------

module hrs_rotate
  import hrs_pkg::*;
#(
    parameter int W        = 22,
    parameter bit POSITIVE = 1'b0,
    // Input to output in enabled cycles, fixed by the structure
    parameter int LATENCY  = 3
) (
    input  logic                clk,
    // verilator lint_off UNUSEDSIGNAL
    // The pipeline holds data only, so it needs no reset.
    input  logic                rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                en,
    input  logic      [2*W-1:0] rot_in_data,
    input  hrs_trig_t           rot_in_trig,
    output logic      [2*W-1:0] rot_out_data
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  // Each 18-bit trig value is split into a signed upper and an unsigned
  // lower part of SPLIT bits, so that the multipliers are W x 9.
  localparam int SPLIT = W_TRIG / 2;
  localparam int W_HI = W + W_TRIG - SPLIT;
  localparam int W_LO = W + SPLIT + 1;
  localparam int W_HI_SUM = W_HI + 1;
  localparam int W_LO_SUM = W_LO + 2;
  localparam int W_SUM = W + W_TRIG + 2;
  localparam int FRAC = 16;

  localparam logic signed [W_LO_SUM-1:0] HALF = W_LO_SUM'(2 ** (FRAC - 1));

  if (LATENCY != 3) begin : g_latency_check
    $error("hrs_rotate: LATENCY must be 3");
  end

  // ==========================================================================
  // Partial products
  // ==========================================================================

  logic signed [W-1:0] in_i;
  logic signed [W-1:0] in_q;
  logic signed [W_TRIG-SPLIT-1:0] cos_hi;
  logic signed [W_TRIG-SPLIT-1:0] sin_hi;
  logic signed [SPLIT:0] cos_lo;
  logic signed [SPLIT:0] sin_lo;

  assign in_i   = rot_in_data[W-1:0];
  assign in_q   = rot_in_data[2*W-1:W];
  assign cos_hi = rot_in_trig.c[W_TRIG-1:SPLIT];
  assign sin_hi = rot_in_trig.s[W_TRIG-1:SPLIT];
  assign cos_lo = {1'b0, rot_in_trig.c[SPLIT-1:0]};
  assign sin_lo = {1'b0, rot_in_trig.s[SPLIT-1:0]};

  logic signed [W_HI-1:0] ic_hi_s1;
  logic signed [W_HI-1:0] is_hi_s1;
  logic signed [W_HI-1:0] qc_hi_s1;
  logic signed [W_HI-1:0] qs_hi_s1;
  logic signed [W_LO-1:0] ic_lo_s1;
  logic signed [W_LO-1:0] is_lo_s1;
  logic signed [W_LO-1:0] qc_lo_s1;
  logic signed [W_LO-1:0] qs_lo_s1;

  always_ff @(posedge clk) begin
    if (en) begin
      ic_hi_s1 <= in_i * cos_hi;
      is_hi_s1 <= in_i * sin_hi;
      qc_hi_s1 <= in_q * cos_hi;
      qs_hi_s1 <= in_q * sin_hi;
      ic_lo_s1 <= in_i * cos_lo;
      is_lo_s1 <= in_i * sin_lo;
      qc_lo_s1 <= in_q * cos_lo;
      qs_lo_s1 <= in_q * sin_lo;
    end
  end

  // ==========================================================================
  // Cross sums
  // ==========================================================================

  // The rounding constant rides on the lower sums
  logic signed [W_HI_SUM-1:0] out_i_hi_s2;
  logic signed [W_HI_SUM-1:0] out_q_hi_s2;
  logic signed [W_LO_SUM-1:0] out_i_lo_s2;
  logic signed [W_LO_SUM-1:0] out_q_lo_s2;

  always_ff @(posedge clk) begin
    if (en) begin
      if (POSITIVE) begin
        out_i_hi_s2 <= W_HI_SUM'(ic_hi_s1) - W_HI_SUM'(qs_hi_s1);
        out_q_hi_s2 <= W_HI_SUM'(qc_hi_s1) + W_HI_SUM'(is_hi_s1);
        out_i_lo_s2 <= W_LO_SUM'(ic_lo_s1) - W_LO_SUM'(qs_lo_s1) + HALF;
        out_q_lo_s2 <= W_LO_SUM'(qc_lo_s1) + W_LO_SUM'(is_lo_s1) + HALF;
      end else begin
        out_i_hi_s2 <= W_HI_SUM'(ic_hi_s1) + W_HI_SUM'(qs_hi_s1);
        out_q_hi_s2 <= W_HI_SUM'(qc_hi_s1) - W_HI_SUM'(is_hi_s1);
        out_i_lo_s2 <= W_LO_SUM'(ic_lo_s1) + W_LO_SUM'(qs_lo_s1) + HALF;
        out_q_lo_s2 <= W_LO_SUM'(qc_lo_s1) - W_LO_SUM'(is_lo_s1) + HALF;
      end
    end
  end

  // ==========================================================================
  // Merge and round
  // ==========================================================================

  logic signed [W_SUM-1:0] out_i_sum;
  logic signed [W_SUM-1:0] out_q_sum;

  assign out_i_sum = (W_SUM'(out_i_hi_s2) <<< SPLIT) + W_SUM'(out_i_lo_s2);
  assign out_q_sum = (W_SUM'(out_q_hi_s2) <<< SPLIT) + W_SUM'(out_q_lo_s2);

  // The result fits W bits for normalized inputs, so the upper bits are
  // dropped without a check here.
  always_ff @(posedge clk) begin
    if (en) begin
      rot_out_data <= {out_q_sum[FRAC+:W], out_i_sum[FRAC+:W]};
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Bits above the result and below the rounding point are discarded.
  logic unused_sum_bits;
  assign unused_sum_bits = ^{out_i_sum[W_SUM-1:FRAC+W], out_q_sum[W_SUM-1:FRAC+W],
                             out_i_sum[FRAC-1:0], out_q_sum[FRAC-1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
