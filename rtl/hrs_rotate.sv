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

  // Each sample and each trig value is split into a signed upper and an
  // unsigned lower part, so that every multiplier is at most 12 x 10.
  localparam int DATA_SPLIT = W / 2;
  localparam int TRIG_SPLIT = W_TRIG / 2;
  localparam int W_PART = DATA_SPLIT + TRIG_SPLIT + 2;
  localparam int W_HI_SUM = W - DATA_SPLIT + W_TRIG + 2;
  localparam int W_LO_SUM = DATA_SPLIT + W_TRIG + 3;
  localparam int W_SUM = W + W_TRIG + 2;
  localparam int FRAC = 16;

  localparam logic signed [W_LO_SUM-1:0] HALF = W_LO_SUM'(2 ** (FRAC - 1));

  if (LATENCY != 3) begin : g_latency_check
    $error("hrs_rotate: LATENCY must be 3");
  end

  // ==========================================================================
  // Partial products
  // ==========================================================================

  typedef struct packed {
    logic signed [W_PART-1:0] hi_hi;
    logic signed [W_PART-1:0] hi_lo;
    logic signed [W_PART-1:0] lo_hi;
    logic signed [W_PART-1:0] lo_lo;
  } part_products_t;

  function automatic part_products_t part_products(input logic signed [W-1:0] data,
                                                   input logic signed [W_TRIG-1:0] trig);
    logic signed [W-DATA_SPLIT-1:0] data_hi;
    logic signed [DATA_SPLIT:0] data_lo;
    logic signed [W_TRIG-TRIG_SPLIT-1:0] trig_hi;
    logic signed [TRIG_SPLIT:0] trig_lo;
    part_products_t products;
    data_hi = data[W-1:DATA_SPLIT];
    data_lo = {1'b0, data[DATA_SPLIT-1:0]};
    trig_hi = trig[W_TRIG-1:TRIG_SPLIT];
    trig_lo = {1'b0, trig[TRIG_SPLIT-1:0]};
    products.hi_hi = data_hi * trig_hi;
    products.hi_lo = data_hi * trig_lo;
    products.lo_hi = data_lo * trig_hi;
    products.lo_lo = data_lo * trig_lo;
    return products;
  endfunction

  // Upper and lower data part of one product, each over the whole trig value
  function automatic logic signed [W_HI_SUM-1:0] upper_sum(
      input logic signed [W_PART-1:0] by_trig_hi, input logic signed [W_PART-1:0] by_trig_lo);
    return (W_HI_SUM'(by_trig_hi) <<< TRIG_SPLIT) + W_HI_SUM'(by_trig_lo);
  endfunction

  function automatic logic signed [W_LO_SUM-1:0] lower_sum(
      input logic signed [W_PART-1:0] by_trig_hi, input logic signed [W_PART-1:0] by_trig_lo);
    return (W_LO_SUM'(by_trig_hi) <<< TRIG_SPLIT) + W_LO_SUM'(by_trig_lo);
  endfunction

  logic signed    [W-1:0] in_i;
  logic signed    [W-1:0] in_q;
  part_products_t         ic_s1;
  part_products_t         is_s1;
  part_products_t         qc_s1;
  part_products_t         qs_s1;

  assign in_i = rot_in_data[W-1:0];
  assign in_q = rot_in_data[2*W-1:W];

  always_ff @(posedge clk) begin
    if (en) begin
      ic_s1 <= part_products(in_i, rot_in_trig.c);
      is_s1 <= part_products(in_i, rot_in_trig.s);
      qc_s1 <= part_products(in_q, rot_in_trig.c);
      qs_s1 <= part_products(in_q, rot_in_trig.s);
    end
  end

  // ==========================================================================
  // Cross sums
  // ==========================================================================

  // Upper and lower data part of each product
  logic signed [W_HI_SUM-1:0] ic_hi;
  logic signed [W_HI_SUM-1:0] is_hi;
  logic signed [W_HI_SUM-1:0] qc_hi;
  logic signed [W_HI_SUM-1:0] qs_hi;
  logic signed [W_LO_SUM-1:0] ic_lo;
  logic signed [W_LO_SUM-1:0] is_lo;
  logic signed [W_LO_SUM-1:0] qc_lo;
  logic signed [W_LO_SUM-1:0] qs_lo;

  assign ic_hi = upper_sum(ic_s1.hi_hi, ic_s1.hi_lo);
  assign is_hi = upper_sum(is_s1.hi_hi, is_s1.hi_lo);
  assign qc_hi = upper_sum(qc_s1.hi_hi, qc_s1.hi_lo);
  assign qs_hi = upper_sum(qs_s1.hi_hi, qs_s1.hi_lo);
  assign ic_lo = lower_sum(ic_s1.lo_hi, ic_s1.lo_lo);
  assign is_lo = lower_sum(is_s1.lo_hi, is_s1.lo_lo);
  assign qc_lo = lower_sum(qc_s1.lo_hi, qc_s1.lo_lo);
  assign qs_lo = lower_sum(qs_s1.lo_hi, qs_s1.lo_lo);

  // The rounding constant rides on the lower sums
  logic signed [W_HI_SUM-1:0] out_i_hi_s2;
  logic signed [W_HI_SUM-1:0] out_q_hi_s2;
  logic signed [W_LO_SUM-1:0] out_i_lo_s2;
  logic signed [W_LO_SUM-1:0] out_q_lo_s2;

  always_ff @(posedge clk) begin
    if (en) begin
      if (POSITIVE) begin
        out_i_hi_s2 <= ic_hi - qs_hi;
        out_q_hi_s2 <= qc_hi + is_hi;
        out_i_lo_s2 <= ic_lo - qs_lo + HALF;
        out_q_lo_s2 <= qc_lo + is_lo + HALF;
      end else begin
        out_i_hi_s2 <= ic_hi + qs_hi;
        out_q_hi_s2 <= qc_hi - is_hi;
        out_i_lo_s2 <= ic_lo + qs_lo + HALF;
        out_q_lo_s2 <= qc_lo - is_lo + HALF;
      end
    end
  end

  // ==========================================================================
  // Merge and round
  // ==========================================================================

  logic signed [W_SUM-1:0] out_i_sum;
  logic signed [W_SUM-1:0] out_q_sum;

  assign out_i_sum = (W_SUM'(out_i_hi_s2) <<< DATA_SPLIT) + W_SUM'(out_i_lo_s2);
  assign out_q_sum = (W_SUM'(out_q_hi_s2) <<< DATA_SPLIT) + W_SUM'(out_q_lo_s2);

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
