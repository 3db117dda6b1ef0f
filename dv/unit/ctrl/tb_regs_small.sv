// ----------------------------------------------------------------------------
// tb_regs_small.sv : register file test, small build
// ----------------------------------------------------------------------------

module tb_regs_small;
  tb_regs #(
      .N_CHANNELS(4),
      .N_STREAMS (1),
      .N_LANES   (1),
      .LOG2_NMAX (10)
  ) tb ();
endmodule
