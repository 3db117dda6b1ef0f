// ----------------------------------------------------------------------------
// hrs_frame_units.f : frame processor units and top, without shared files
// ----------------------------------------------------------------------------

// ============================================================================
// Synchronizer of the range processor's completion
// ============================================================================
rtl/hrs_sync.sv

// ============================================================================
// Units
// ============================================================================
rtl/hrs_frame_regs_log.sv
rtl/hrs_frame_regs.sv
rtl/hrs_frame_job.sv
rtl/hrs_cube_fetch.sv
rtl/hrs_cube_write.sv
rtl/hrs_corner_turn.sv
rtl/hrs_cell_pkg.sv
rtl/hrs_cell_power.sv
rtl/hrs_cell_band.sv
rtl/hrs_cell_read.sv
rtl/hrs_cell_buffer.sv

// ============================================================================
// TDM rotation, with the range processor's sincos and rotation
// ============================================================================
rtl/hrs_sincos.sv
rtl/hrs_rotate.sv
rtl/hrs_tdm_rotate.sv

// ============================================================================
// Top
// ============================================================================
rtl/hrs_frame_top.sv
