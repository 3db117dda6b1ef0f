// ----------------------------------------------------------------------------
// hrs_frame_checkers.f : frame processor bound assertion checkers
// ----------------------------------------------------------------------------
rtl/checkers/hrs_cell_buffer_checker.sv
