// ----------------------------------------------------------------------------
// tb_fft_fixed_small.sv : FFT engine test, forward fixed mode, small build
// ----------------------------------------------------------------------------

module tb_fft_fixed_small;
  tb_fft #(
      .N_LANES  (1),
      .LOG2_NMAX(10),
      .W_IN     (29),
      .W_OUT    (32),
      .INVERSE  (1'b0),
      .FIXED    (1'b1)
  ) tb ();
endmodule
