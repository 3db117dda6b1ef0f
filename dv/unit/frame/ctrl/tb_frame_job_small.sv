// ----------------------------------------------------------------------------
// tb_frame_job_small.sv : job sequencer test, small build
// ----------------------------------------------------------------------------

module tb_frame_job_small;
  tb_frame_job #(.N_CHANNELS(4)) tb ();
endmodule
