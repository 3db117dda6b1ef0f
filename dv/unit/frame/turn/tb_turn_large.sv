// ----------------------------------------------------------------------------
// tb_turn_large.sv : corner turn test, large build
// ----------------------------------------------------------------------------

module tb_turn_large;
  tb_turn #(
      .N_CHANNELS(16),
      .N_LANES   (2)
  ) tb ();
endmodule
