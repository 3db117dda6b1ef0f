// ----------------------------------------------------------------------------
// tb_cube_fetch_small.sv : cube fetch test, small build
// ----------------------------------------------------------------------------

module tb_cube_fetch_small;
  tb_cube_fetch #(.N_CHANNELS(4)) tb ();
endmodule
