// ----------------------------------------------------------------------------
// tb_fft_fwd_small.sv : FFT engine test, forward block floating point, small build
// ----------------------------------------------------------------------------

module tb_fft_fwd_small;
  tb_fft #(
      .N_LANES  (1),
      .LOG2_NMAX(10),
      .W_IN     (22),
      .W_OUT    (22),
      .INVERSE  (1'b0),
      .FIXED    (1'b0)
  ) tb ();
endmodule
