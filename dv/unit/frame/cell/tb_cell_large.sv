// ----------------------------------------------------------------------------
// tb_cell_large.sv : cell buffer test, large build
// ----------------------------------------------------------------------------

module tb_cell_large;
  tb_cell_buffer #(
      .N_CHANNELS(16),
      .N_LANES   (2)
  ) tb ();
endmodule
