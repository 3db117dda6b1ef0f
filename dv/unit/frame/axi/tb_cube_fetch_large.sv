// ----------------------------------------------------------------------------
// tb_cube_fetch_large.sv : cube fetch test, large build
// ----------------------------------------------------------------------------

module tb_cube_fetch_large;
  tb_cube_fetch #(.N_CHANNELS(16)) tb ();
endmodule
