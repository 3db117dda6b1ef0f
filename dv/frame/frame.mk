# ----------------------------------------------------------------------------
# frame.mk : top-level cases of the frame processor
# ----------------------------------------------------------------------------

# ============================================================================
# Testbench files
# ============================================================================

FRAME_TB_FILES := -f rtl/hrs_frame.f -f rtl/hrs_frame_checkers.f \
    dv/tb/hrs_tb_pkg.sv \
    dv/frame/hrs_frame_tb_pkg.sv \
    dv/frame/hrs_frame_port_checker.sv \
    dv/frame/hrs_frame_axi_mem.sv \
    dv/frame/hrs_frame_host.sv \
    dv/frame/hrs_frame_tb_top.sv

FRAME_SEED    ?= 1
FRAME_TIMEOUT ?= 900

# One Verilator build of the testbench for each build of the block
frame_tb_large_SHARED_TOP   := hrs_frame_tb_top
frame_tb_large_SHARED_FILES := $(FRAME_TB_FILES)
frame_tb_small_SHARED_TOP   := hrs_frame_tb_top
frame_tb_small_SHARED_FILES := +define+HRS_SMALL $(FRAME_TB_FILES)

# ============================================================================
# Case declaration
# ============================================================================

# $(1) test name, $(2) case name, $(3) build (large or small), $(4) wall-clock
# limit in s, $(5) seed, $(6) simulators (every one when empty)
define frame_run
TESTS += $(1)
$(1)_TOP     := hrs_frame_tb_top
$(1)_FILES   := $(if $(filter small,$(3)),+define+HRS_SMALL) $(FRAME_TB_FILES)
$(1)_SHARED  := frame_tb_$(3)
$(1)_ARGS    := +seed=$(5) +case=@TEST@/case +run=@RUN@
$(1)_PRE     := python3 dv/model/gen_frame_case.py --case $(2) --seed $(5) --build $(3) --out @TEST@/case
$(1)_POST    := python3 dv/model/check_frame_case.py --case @TEST@/case --run @RUN@
$(1)_DUT     := hrs_frame_top
$(1)_TIMEOUT := $(4)
$(1)_SIMS    := $(6)
endef

# Both builds: the large one under the case name, the small one with _small
frame_case = $(eval $(call frame_run,$(1),$(1),large,$(2),$(FRAME_SEED))) \
    $(eval $(call frame_run,$(1)_small,$(1),small,$(2),$(FRAME_SEED)))

# Large build only
frame_case_large = $(eval $(call frame_run,$(1),$(1),large,$(2),$(FRAME_SEED)))

# Both builds on a further seed $(3), named case_seedN and case_small_seedN
frame_case_seed = $(eval $(call frame_run,$(1)_seed$(3),$(1),large,$(2),$(3))) \
    $(eval $(call frame_run,$(1)_small_seed$(3),$(1),small,$(2),$(3)))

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

# Throughput, large build only
$(call frame_case_large,frame_top_throughput,2400)
$(call frame_case_large,frame_top_throughput_queue,3600)
$(call frame_case_large,frame_top_short_bursts,2400)
