// ----------------------------------------------------------------------------
// hrs_checkers.f : bound assertion checkers
// ----------------------------------------------------------------------------

// ============================================================================
// Primitives
// ============================================================================
rtl/checkers/hrs_fifo_checker.sv
rtl/checkers/hrs_skid_checker.sv
rtl/checkers/hrs_ram_checker.sv

// ============================================================================
// Units
// ============================================================================
rtl/checkers/hrs_block_checker.sv
rtl/checkers/hrs_ingest_checker.sv
rtl/checkers/hrs_mitigate_checker.sv
rtl/checkers/hrs_chirp_records_checker.sv
rtl/checkers/hrs_ref_extract_checker.sv
rtl/checkers/hrs_estimator_checker.sv
rtl/checkers/hrs_chirp_timing_checker.sv
rtl/checkers/hrs_chirp_buffer_checker.sv
rtl/checkers/hrs_compensate_checker.sv
rtl/checkers/hrs_deskew_checker.sv
rtl/checkers/hrs_window_checker.sv
rtl/checkers/hrs_bin_select_checker.sv
rtl/checkers/hrs_fft_tag_checker.sv
rtl/checkers/hrs_fft_checker.sv
rtl/checkers/hrs_dma_checker.sv
rtl/checkers/hrs_dma_lane_checker.sv
rtl/checkers/hrs_dma_burst_checker.sv
rtl/checkers/hrs_regs_checker.sv
rtl/checkers/hrs_top_checker.sv
rtl/checkers/hrs_regs_log_checker.sv
