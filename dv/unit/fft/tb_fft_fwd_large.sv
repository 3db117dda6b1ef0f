// ----------------------------------------------------------------------------
// tb_fft_fwd_large.sv : FFT engine test, forward block floating point, large build
// ----------------------------------------------------------------------------

module tb_fft_fwd_large;
  tb_fft #(
      .N_LANES  (2),
      .LOG2_NMAX(11),
      .W_IN     (22),
      .W_OUT    (22),
      .INVERSE  (1'b0),
      .FIXED    (1'b0)
  ) tb ();
endmodule
