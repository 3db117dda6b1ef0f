// ----------------------------------------------------------------------------
// tb_cube_write_large.sv : cube writer test, large build
// ----------------------------------------------------------------------------

module tb_cube_write_large;
  tb_cube_write #(.N_CHANNELS(16)) tb ();
endmodule
