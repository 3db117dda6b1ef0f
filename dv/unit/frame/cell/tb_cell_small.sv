// ----------------------------------------------------------------------------
// tb_cell_small.sv : cell buffer test, small build
// ----------------------------------------------------------------------------

module tb_cell_small;
  tb_cell_buffer #(
      .N_CHANNELS(4),
      .N_LANES   (1)
  ) tb ();
endmodule
