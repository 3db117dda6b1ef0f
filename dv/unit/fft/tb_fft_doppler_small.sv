// ----------------------------------------------------------------------------
// tb_fft_doppler_small.sv : FFT engine test, Doppler instance, small build
// ----------------------------------------------------------------------------

module tb_fft_doppler_small;
  tb_fft #(
      .N_LANES  (1),
      .LOG2_NMAX(hrs_frame_pkg::LOG2_NDMAX),
      .LOG2_NMIN(hrs_frame_pkg::LOG2_NDMIN),
      .W_IN     (hrs_frame_pkg::W_DIN),
      .W_OUT    (hrs_frame_pkg::W_DOUT),
      .INVERSE  (1'b0),
      .FIXED    (1'b1),
      .SB_T     (hrs_frame_pkg::hrs_dop_sb_t)
  ) tb ();
endmodule
