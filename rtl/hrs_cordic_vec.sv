// ----------------------------------------------------------------------------
// hrs_cordic_vec.sv : pipelined vectoring CORDIC, phase and magnitude
// ----------------------------------------------------------------------------

module hrs_cordic_vec
  import hrs_pkg::*;
#(
    // Sample to result in enabled cycles, checked against the structure
    parameter int LATENCY = 21
) (
    input  logic                    clk,
    // verilator lint_off UNUSEDSIGNAL
    // The pipeline holds data only, so it needs no reset.
    input  logic                    rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    en,
    input  hrs_cond_sample_t        cordic_in_sample,
    output logic             [23:0] cordic_out_phase,
    output logic             [19:0] cordic_out_magnitude
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int N_ITER = 20;
  localparam int W_XY = 24;
  localparam int W_Z = 24;
  localparam int FRAC = 4;

  localparam logic [W_Z-1:0] HALF_TURN = W_Z'(1) << (W_Z - 1);

  // atan(2^-i) in 2^-24 turns, rounded away from zero
  localparam logic [W_Z-1:0] ATAN[N_ITER] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20,
      24'd10,
      24'd5
  };

  if (LATENCY != N_ITER + 1) begin : g_latency_check
    $error("hrs_cordic_vec: LATENCY must be %0d", N_ITER + 1);
  end

  // ==========================================================================
  // Half-turn pre-rotation
  // ==========================================================================

  logic signed [W_XY-1:0] x_s  [N_ITER+1];
  logic signed [W_XY-1:0] y_s  [N_ITER+1];
  logic        [ W_Z-1:0] z_s  [N_ITER+1];

  logic signed [W_XY-1:0] x_in;
  logic signed [W_XY-1:0] y_in;

  assign x_in = W_XY'(cordic_in_sample.i) <<< FRAC;
  assign y_in = W_XY'(cordic_in_sample.q) <<< FRAC;

  always_ff @(posedge clk) begin
    if (en) begin
      if (x_in < 0) begin
        x_s[0] <= -x_in;
        y_s[0] <= -y_in;
        z_s[0] <= HALF_TURN;
      end else begin
        x_s[0] <= x_in;
        y_s[0] <= y_in;
        z_s[0] <= '0;
      end
    end
  end

  // ==========================================================================
  // Iterations
  // ==========================================================================

  for (genvar i = 0; i < N_ITER; i++) begin : g_iter
    always_ff @(posedge clk) begin
      if (en) begin
        if (y_s[i] >= 0) begin
          x_s[i+1] <= x_s[i] + (y_s[i] >>> i);
          y_s[i+1] <= y_s[i] - (x_s[i] >>> i);
          z_s[i+1] <= z_s[i] + ATAN[i];
        end else begin
          x_s[i+1] <= x_s[i] - (y_s[i] >>> i);
          y_s[i+1] <= y_s[i] + (x_s[i] >>> i);
          z_s[i+1] <= z_s[i] - ATAN[i];
        end
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  // x is never negative after the pre-rotation, and below 2^23
  assign cordic_out_phase = z_s[N_ITER];
  assign cordic_out_magnitude = 20'(x_s[N_ITER] >>> FRAC);

endmodule
