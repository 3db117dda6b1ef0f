// ----------------------------------------------------------------------------
// tb_frame_regs_small.sv : frame register test, small build
// ----------------------------------------------------------------------------

module tb_frame_regs_small;
  tb_frame_regs #(
      .N_CHANNELS(4),
      .N_LANES   (1)
  ) tb ();
endmodule
