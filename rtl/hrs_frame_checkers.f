// ----------------------------------------------------------------------------
// hrs_frame_checkers.f : frame processor bound assertion checkers
// ----------------------------------------------------------------------------

// ============================================================================
// Units
// ============================================================================
rtl/checkers/hrs_frame_regs_checker.sv
rtl/checkers/hrs_frame_regs_log_checker.sv
rtl/checkers/hrs_frame_job_checker.sv
rtl/checkers/hrs_cube_fetch_checker.sv
rtl/checkers/hrs_cube_write_checker.sv
rtl/checkers/hrs_corner_turn_checker.sv
rtl/checkers/hrs_cell_buffer_checker.sv
rtl/checkers/hrs_tdm_rotate_checker.sv

// ============================================================================
// Doppler FFT, the range processor's engine
// ============================================================================
rtl/checkers/hrs_fft_tag_checker.sv
rtl/checkers/hrs_fft_checker.sv
