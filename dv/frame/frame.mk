# ----------------------------------------------------------------------------
# frame.mk : top-level cases of the frame processor
# ----------------------------------------------------------------------------

# The testbench files, its shared builds and frame_tb_case come from
# dv/frame/bench.mk, which make reads first.

FRAME_SEED    ?= 1
FRAME_TIMEOUT ?= 900

# Both builds: the large one under the case name, the small one with _small
frame_case = $(eval $(call frame_tb_case,$(1),$(1),large,$(2),$(FRAME_SEED))) \
    $(eval $(call frame_tb_case,$(1)_small,$(1),small,$(2),$(FRAME_SEED)))

# Large build only
frame_case_large = $(eval $(call frame_tb_case,$(1),$(1),large,$(2),$(FRAME_SEED)))

# Both builds on a further seed $(3), named case_seedN and case_small_seedN
frame_case_seed = $(eval $(call frame_tb_case,$(1)_seed$(3),$(1),large,$(2),$(3))) \
    $(eval $(call frame_tb_case,$(1)_small_seed$(3),$(1),small,$(2),$(3)))

# ============================================================================
# Cases
# ============================================================================

# Registers and plain jobs
$(call frame_case,frame_top_regs,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_m16,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_m32,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_m64,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_m128,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_m512,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_r1,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_rows_max,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_two_jobs,$(FRAME_TIMEOUT))

# Numerics
$(call frame_case,frame_top_sqnr,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_power_full,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_near_reflector,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_thermal,$(FRAME_TIMEOUT))

# Missing chirps and rejected jobs
$(call frame_case,frame_top_missing,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_all_missing,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_illegal,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_offset_reject,$(FRAME_TIMEOUT))

# Memory errors
$(call frame_case,frame_top_read_error,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_write_error,$(FRAME_TIMEOUT))

# Queues, start rule and window banks
$(call frame_case,frame_top_job_queue_full,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_cpl_full,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_flush,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_order,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_wait,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_range_active,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_window_busy,$(FRAME_TIMEOUT))

# Resets
$(call frame_case,frame_top_reset_read,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_reset_write,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_reset_between,$(FRAME_TIMEOUT))

# Stress
$(call frame_case,frame_top_size_mix,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_wrap,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_log_full,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_random,$(FRAME_TIMEOUT))
$(call frame_case_seed,frame_top_random,$(FRAME_TIMEOUT),2)
$(call frame_case_seed,frame_top_random,$(FRAME_TIMEOUT),3)

# TDM and DDMA jobs
$(call frame_case,frame_top_tdm1,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_tdm3,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_tdm12,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_ddma8,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_ddma16,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_ddma_tie,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_tdm_sqnr,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_ddma_sqnr,$(FRAME_TIMEOUT))
$(call frame_case,frame_top_mode_reject,$(FRAME_TIMEOUT))

# Throughput, large build only
$(call frame_case_large,frame_top_throughput,2400)
$(call frame_case_large,frame_top_throughput_queue,3600)
$(call frame_case_large,frame_top_short_bursts,2400)

# Jobs of every mode back to back
$(call frame_case,frame_top_mode_change,$(FRAME_TIMEOUT))

# TDM and DDMA throughput, the small build on its own channels
$(call frame_case,frame_top_tdm_throughput,3600)
$(call frame_case,frame_top_ddma_throughput,2400)
