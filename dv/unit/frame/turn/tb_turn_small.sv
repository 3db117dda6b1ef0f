// ----------------------------------------------------------------------------
// tb_turn_small.sv : corner turn test, small build
// ----------------------------------------------------------------------------

module tb_turn_small;
  tb_turn #(
      .N_CHANNELS(4),
      .N_LANES   (1)
  ) tb ();
endmodule
