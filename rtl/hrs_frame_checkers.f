// ----------------------------------------------------------------------------
// hrs_frame_checkers.f : frame processor bound assertion checkers
// ----------------------------------------------------------------------------

