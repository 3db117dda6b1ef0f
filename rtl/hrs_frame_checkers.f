// ----------------------------------------------------------------------------
// hrs_frame_checkers.f : frame processor bound assertion checkers
// ----------------------------------------------------------------------------

// ============================================================================
// Units
// ============================================================================
rtl/checkers/hrs_frame_regs_checker.sv
rtl/checkers/hrs_frame_job_checker.sv
rtl/checkers/hrs_cube_fetch_checker.sv
rtl/checkers/hrs_cube_write_checker.sv
rtl/checkers/hrs_cell_buffer_checker.sv
