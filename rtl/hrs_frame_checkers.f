// ----------------------------------------------------------------------------
// hrs_frame_checkers.f : frame processor bound assertion checkers
// ----------------------------------------------------------------------------

rtl/checkers/hrs_corner_turn_checker.sv
