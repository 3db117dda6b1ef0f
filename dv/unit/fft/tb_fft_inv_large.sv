// ----------------------------------------------------------------------------
// tb_fft_inv_large.sv : FFT engine test, inverse block floating point, large build
// ----------------------------------------------------------------------------

module tb_fft_inv_large;
  tb_fft #(
      .N_LANES  (2),
      .LOG2_NMAX(11),
      .W_IN     (22),
      .W_OUT    (22),
      .INVERSE  (1'b1),
      .FIXED    (1'b0)
  ) tb ();
endmodule
