// ----------------------------------------------------------------------------
// tb_rotate_small.sv : TDM rotation test, small build
// ----------------------------------------------------------------------------

module tb_rotate_small;
  tb_rotate #(.N_LANES(1)) tb ();
endmodule
