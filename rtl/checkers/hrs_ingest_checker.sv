// ----------------------------------------------------------------------------
// hrs_ingest_checker.sv : stream handshake assertions
// ----------------------------------------------------------------------------

module hrs_ingest_checker
  import hrs_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic [AXIS_DATA_W-1:0] s_axis_tdata,
    input logic                   s_axis_tlast,
    input logic                   ingest_timing_valid,
    input logic                   ingest_timing_last,
    input logic                   ingest_regs_wait
);

  // Ready
  ready_out_of_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> s_axis_tready)
  else $error("%m: tready low out of reset");

  // Source rules
  source_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ))
  else $error("%m: beat withdrawn or changed before it was taken");

  // Stage s1
  valid_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ingest_timing_valid == $past(
      s_axis_tvalid && s_axis_tready
  ))
  else $error("%m: s1 valid does not follow the handshake");

  last_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_timing_last |-> ingest_timing_valid)
  else $error("%m: last without a beat");

  wait_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ingest_regs_wait == $past(
      s_axis_tvalid && !s_axis_tready
  ))
  else $error("%m: wait flag does not follow the handshake");

  // Coverage. The block must never hold a beat, so this point stays at zero.
  beat_held_c :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && s_axis_tvalid && !s_axis_tready);

endmodule

bind hrs_ingest hrs_ingest_checker u_ingest_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_tvalid      (s_axis_tvalid),
    .s_axis_tready      (s_axis_tready),
    .s_axis_tdata       (s_axis_tdata),
    .s_axis_tlast       (s_axis_tlast),
    .ingest_timing_valid(ingest_timing_valid),
    .ingest_timing_last (ingest_timing_last),
    .ingest_regs_wait   (ingest_regs_wait)
);
