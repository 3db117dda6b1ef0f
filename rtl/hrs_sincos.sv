// ----------------------------------------------------------------------------
// hrs_sincos.sv : pipelined CORDIC sine and cosine generator
// ----------------------------------------------------------------------------

module hrs_sincos
  import hrs_pkg::*;
#(
    // Phase to result in enabled cycles. Users pass their own copy of the
    // value so that a change of the structure fails at elaboration.
    parameter int LATENCY = 20
) (
    input  logic                    clk,
    // verilator lint_off UNUSEDSIGNAL
    // The pipeline holds data only, so it needs no reset.
    input  logic                    rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    en,
    input  logic      [W_PHASE-1:0] sincos_in_phase,
    output hrs_trig_t               sincos_out_trig
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int N_ITER = 18;
  localparam int W_XY = 21;
  localparam int W_Z = 24;
  localparam int QUADRANT_LSB = W_PHASE - 2;

  // The phase enters at 2^-24 turns, the unit of the angle table
  localparam int Z_SCALE = 4;

  localparam logic signed [W_XY-1:0] X0 = 21'sd318375;

  // atan(2^-i) in 2^-24 turns, rounded away from zero
  localparam logic signed [W_Z-1:0] ATAN[N_ITER] = '{
      24'sd2097152,
      24'sd1238021,
      24'sd654136,
      24'sd332050,
      24'sd166669,
      24'sd83416,
      24'sd41718,
      24'sd20860,
      24'sd10430,
      24'sd5215,
      24'sd2608,
      24'sd1304,
      24'sd652,
      24'sd326,
      24'sd163,
      24'sd81,
      24'sd41,
      24'sd20
  };

  if (LATENCY != N_ITER + 2) begin : g_latency_check
    $error("hrs_sincos: LATENCY must be %0d", N_ITER + 2);
  end

  // ==========================================================================
  // Iterations
  // ==========================================================================

  logic signed [W_XY-1:0] x_s       [N_ITER];
  logic signed [W_XY-1:0] y_s       [N_ITER];
  logic signed [ W_Z-1:0] z_s       [N_ITER];
  logic        [     1:0] quadrant_s[N_ITER];

  // The first iteration always rotates forward from (X0, 0)
  always_ff @(posedge clk) begin
    if (en) begin
      x_s[0] <= X0;
      y_s[0] <= X0;
      z_s[0] <= {2'b00, sincos_in_phase[QUADRANT_LSB-1:0], Z_SCALE'(0)} - ATAN[0];
      quadrant_s[0] <= sincos_in_phase[W_PHASE-1:QUADRANT_LSB];
    end
  end

  for (genvar i = 1; i < N_ITER; i++) begin : g_iter
    logic forward;

    assign forward = !z_s[i-1][W_Z-1];

    always_ff @(posedge clk) begin
      if (en) begin
        x_s[i] <= forward ? x_s[i-1] - (y_s[i-1] >>> i) : x_s[i-1] + (y_s[i-1] >>> i);
        y_s[i] <= forward ? y_s[i-1] + (x_s[i-1] >>> i) : y_s[i-1] - (x_s[i-1] >>> i);
        z_s[i] <= forward ? z_s[i-1] - ATAN[i] : z_s[i-1] + ATAN[i];
        quadrant_s[i] <= quadrant_s[i-1];
      end
    end
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================

  localparam int ROUND_SHIFT = W_XY - W_TRIG;

  // verilator lint_off UNUSEDSIGNAL
  // The bits below the rounding point are dropped.
  logic signed [  W_XY-1:0] cos_sum;
  logic signed [  W_XY-1:0] sin_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [W_TRIG-1:0] cos_round_s;
  logic signed [W_TRIG-1:0] sin_round_s;
  logic        [       1:0] quadrant_round_s;

  assign cos_sum = x_s[N_ITER-1] + W_XY'(2 ** (ROUND_SHIFT - 1));
  assign sin_sum = y_s[N_ITER-1] + W_XY'(2 ** (ROUND_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (en) begin
      cos_round_s <= cos_sum[W_XY-1:ROUND_SHIFT];
      sin_round_s <= sin_sum[W_XY-1:ROUND_SHIFT];
      quadrant_round_s <= quadrant_s[N_ITER-1];
    end
  end

  // ==========================================================================
  // Quadrant
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (en) begin
      unique case (quadrant_round_s)
        2'd0: begin
          sincos_out_trig.c <= cos_round_s;
          sincos_out_trig.s <= sin_round_s;
        end
        2'd1: begin
          sincos_out_trig.c <= -sin_round_s;
          sincos_out_trig.s <= cos_round_s;
        end
        2'd2: begin
          sincos_out_trig.c <= -cos_round_s;
          sincos_out_trig.s <= -sin_round_s;
        end
        default: begin
          sincos_out_trig.c <= sin_round_s;
          sincos_out_trig.s <= -cos_round_s;
        end
      endcase
    end
  end

endmodule
