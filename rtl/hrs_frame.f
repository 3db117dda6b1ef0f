// ----------------------------------------------------------------------------
// hrs_frame.f : design files of the frame processor
// ----------------------------------------------------------------------------

// ============================================================================
// Packages
// ============================================================================
rtl/hrs_pkg.sv
rtl/hrs_frame_pkg.sv
rtl/macros/hrs_macro_pkg.sv

// ============================================================================
// Memory macros, ports only under SYNTHESIS
// ============================================================================
rtl/macros/hrs_macro_sp_model.sv
rtl/macros/hrs_macro_rf_model.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram_32x46.sv
rtl/macros/fakeram_64x20.sv
rtl/macros/fakeram_64x22.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/hrs_macro_sp.sv
rtl/macros/hrs_macro_rf.sv

// ============================================================================
// Primitives
// ============================================================================
rtl/hrs_reset_sync.sv
rtl/hrs_skid.sv
rtl/hrs_ram_sp.sv
rtl/hrs_ram_1r1w.sv
rtl/hrs_fifo.sv

// ============================================================================
// Doppler FFT, the range processor's engine
// ============================================================================
rtl/hrs_fft_twiddle_rom.sv
rtl/hrs_fft_round.sv
rtl/hrs_fft_tag_delay.sv
rtl/hrs_fft_delay.sv
rtl/hrs_fft_bf_stage.sv
rtl/hrs_fft_twiddle_mult.sv
rtl/hrs_fft_peak.sv
rtl/hrs_fft_normalize.sv
rtl/hrs_fft_reorder.sv
rtl/hrs_fft.sv

// ============================================================================
// Units
// ============================================================================
-f rtl/hrs_frame_units.f
