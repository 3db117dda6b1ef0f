// ----------------------------------------------------------------------------
// tb_fft_fixed_large.sv : FFT engine test, forward fixed mode, large build
// ----------------------------------------------------------------------------

module tb_fft_fixed_large;
  tb_fft #(
      .N_LANES  (2),
      .LOG2_NMAX(11),
      .W_IN     (29),
      .W_OUT    (32),
      .INVERSE  (1'b0),
      .FIXED    (1'b1)
  ) tb ();
endmodule
