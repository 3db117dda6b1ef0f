// ----------------------------------------------------------------------------
// hrs_frame_units.f : frame processor units and top, without shared files
// ----------------------------------------------------------------------------

// ============================================================================
// Units
// ============================================================================
rtl/hrs_corner_turn.sv

// ============================================================================
// Top
// ============================================================================
