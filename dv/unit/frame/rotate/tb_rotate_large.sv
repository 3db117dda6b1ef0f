// ----------------------------------------------------------------------------
// tb_rotate_large.sv : TDM rotation test, large build
// ----------------------------------------------------------------------------

module tb_rotate_large;
  tb_rotate #(.N_LANES(2)) tb ();
endmodule
