// ----------------------------------------------------------------------------
// tb_cube_write_small.sv : cube writer test, small build
// ----------------------------------------------------------------------------

module tb_cube_write_small;
  tb_cube_write #(.N_CHANNELS(4)) tb ();
endmodule
