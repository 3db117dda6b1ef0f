// ----------------------------------------------------------------------------
// hrs_frame_units.f : frame processor units and top, without shared files
// ----------------------------------------------------------------------------

// ============================================================================
// Units
// ============================================================================
rtl/hrs_cell_buffer.sv

// ============================================================================
// Top
// ============================================================================
