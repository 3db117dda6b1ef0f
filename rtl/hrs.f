// ----------------------------------------------------------------------------
// hrs.f : design files of the range processor
// ----------------------------------------------------------------------------

// ============================================================================
// Packages
// ============================================================================
rtl/hrs_pkg.sv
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
// Units
// ============================================================================
// Front end
rtl/hrs_ingest.sv
rtl/hrs_condition.sv
rtl/hrs_chirp_records.sv
rtl/hrs_chirp_timing.sv
rtl/hrs_chirp_buffer_write.sv
rtl/hrs_chirp_buffer_entries.sv
rtl/hrs_chirp_buffer_read.sv
rtl/hrs_chirp_buffer.sv

// Interference mitigation and reference extraction
rtl/hrs_mit_detect.sv
rtl/hrs_mit_repair.sv
rtl/hrs_mitigate.sv
rtl/hrs_cordic_vec.sv
rtl/hrs_ref_delay.sv
rtl/hrs_ref_extract.sv

// Polynomial estimator
rtl/hrs_est_mult.sv
rtl/hrs_est_mult_wide.sv
rtl/hrs_est_tables.sv
rtl/hrs_est_project.sv
rtl/hrs_est_decide.sv
rtl/hrs_est_coef.sv
rtl/hrs_estimator.sv

// Rotation, deskew, window, bin selection
rtl/hrs_sincos.sv
rtl/hrs_rotate.sv
rtl/hrs_phase_rotate.sv
rtl/hrs_compensate.sv
rtl/hrs_deskew.sv
rtl/hrs_window.sv
rtl/hrs_bin_select.sv

// FFT engine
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

// Output DMA
rtl/hrs_dma_lane.sv
rtl/hrs_dma_burst.sv
rtl/hrs_dma_frames.sv
rtl/hrs_dma_header.sv
rtl/hrs_dma.sv

// Registers
rtl/hrs_regs_cfg.sv
rtl/hrs_regs_log.sv
rtl/hrs_regs.sv

// ============================================================================
// Top
// ============================================================================
rtl/hrs_top.sv
