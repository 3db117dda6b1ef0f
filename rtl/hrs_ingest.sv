// ----------------------------------------------------------------------------
// hrs_ingest.sv : stream beat register and clip flags
// ----------------------------------------------------------------------------

module hrs_ingest
  import hrs_pkg::*;
#(
    parameter bit HAS_REF = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              s_axis_tvalid,
    output logic                              s_axis_tready,
    input  logic            [AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic                              s_axis_tlast,
    input  logic            [           14:0] cfg_clip_level,
    output logic                              ingest_timing_valid,
    output logic                              ingest_timing_last,
    output hrs_raw_sample_t [ COND_LANES-1:0] ingest_cond_data,
    output logic            [ COND_LANES-1:0] ingest_cond_clip,
    output logic                              ingest_regs_wait
);

  localparam int USED_LANES = HAS_REF ? COND_LANES : REF_LANE;

  logic                             beat_accept;
  hrs_raw_sample_t [COND_LANES-1:0] beat_lanes;
  logic            [COND_LANES-1:0] beat_clip;
  logic signed     [        W_IN:0] level_pos;
  logic signed     [        W_IN:0] beat_i;
  logic signed     [        W_IN:0] beat_q;
  logic signed     [        W_IN:0] level_neg;

  assign beat_accept = s_axis_tvalid & s_axis_tready;
  assign beat_lanes  = s_axis_tdata;

  // ==========================================================================
  // Ready
  // ==========================================================================

  // Ready is a flop released by reset, so it rises on the first edge after
  // rst_n does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tready <= 1'b0;
    end else begin
      s_axis_tready <= 1'b1;
    end
  end

  // ==========================================================================
  // Clip flags
  // ==========================================================================

  assign level_pos = {2'b00, cfg_clip_level};
  assign level_neg = -level_pos;

  always_comb begin
    beat_clip = '0;
    beat_i = '0;
    beat_q = '0;
    for (int lane = 0; lane < USED_LANES; lane++) begin
      beat_i = (W_IN + 1)'(beat_lanes[lane].i);
      beat_q = (W_IN + 1)'(beat_lanes[lane].q);
      beat_clip[lane] = (beat_i >= level_pos) | (beat_i <= level_neg)
                      | (beat_q >= level_pos) | (beat_q <= level_neg);
    end
  end

  // ==========================================================================
  // Stage s1
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_timing_valid <= 1'b0;
      ingest_timing_last  <= 1'b0;
      ingest_regs_wait    <= 1'b0;
    end else begin
      ingest_timing_valid <= beat_accept;
      ingest_timing_last  <= beat_accept & s_axis_tlast;
      ingest_regs_wait    <= s_axis_tvalid & ~s_axis_tready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_cond_clip <= '0;
    end else if (beat_accept) begin
      ingest_cond_clip <= beat_clip;
    end
  end

  for (genvar lane = 0; lane < COND_LANES; lane++) begin : g_lane
    if (lane < USED_LANES) begin : g_used
      always_ff @(posedge clk) begin
        if (beat_accept) begin
          ingest_cond_data[lane] <= beat_lanes[lane];
        end
      end
    end else begin : g_unused
      assign ingest_cond_data[lane] = '0;
    end
  end

endmodule
