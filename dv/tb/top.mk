# ----------------------------------------------------------------------------
# top.mk : top-level cases of the range processor
# ----------------------------------------------------------------------------

# ============================================================================
# Testbench files
# ============================================================================

TOP_TB_FILES := -f rtl/hrs.f -f rtl/hrs_checkers.f \
    dv/tb/hrs_tb_pkg.sv \
    dv/tb/hrs_axis_bfm.sv \
    dv/tb/hrs_seq_bfm.sv \
    dv/tb/hrs_apb_bfm.sv \
    dv/tb/hrs_axi_mem.sv \
    dv/tb/hrs_axi_mem_checker.sv \
    dv/tb/hrs_port_checker.sv \
    dv/tb/hrs_tb_top.sv

TOP_SEED    ?= 1
TOP_TIMEOUT ?= 900

# One Verilator build of the testbench for each build of the block
top_tb_large_SHARED_TOP   := hrs_tb_top
top_tb_large_SHARED_FILES := $(TOP_TB_FILES)
top_tb_small_SHARED_TOP   := hrs_tb_top
top_tb_small_SHARED_FILES := +define+HRS_SMALL $(TOP_TB_FILES)

# ============================================================================
# Case declaration
# ============================================================================

# $(1) test name, $(2) case name, $(3) build (large or small), $(4) wall-clock
# limit in s, $(5) seed, $(6) simulators (every one when empty)
define top_run
TESTS += $(1)
$(1)_TOP     := hrs_tb_top
$(1)_FILES   := $(if $(filter small,$(3)),+define+HRS_SMALL) $(TOP_TB_FILES)
$(1)_SHARED  := top_tb_$(3)
$(1)_ARGS    := +seed=$(5) +case=@TEST@/case +run=@RUN@
$(1)_PRE     := python3 dv/model/gen_case.py --case $(2) --seed $(5) --out @TEST@/case
$(1)_POST    := python3 dv/model/check_case.py --case @TEST@/case --run @RUN@
$(1)_DUT     := hrs_top
$(1)_TIMEOUT := $(4)
$(1)_SIMS    := $(6)
endef

# $(1) case name, $(2) build, $(3) wall-clock limit in s
top_case = $(call top_run,$(1),$(1),$(2),$(3),$(TOP_SEED))

# The same case on a further seed, named case_seedN. $(4) seed, $(5) simulators
top_case_seed = $(call top_run,$(1)_seed$(4),$(1),$(2),$(3),$(4),$(5))

# ============================================================================
# Cases
# ============================================================================

$(eval $(call top_case,top_basic_small,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_small_sizes,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_basic_large,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_sizes,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_flags,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_regs,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_mem_errors,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_long_stall,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_reset,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_throughput,large,2400))
$(eval $(call top_case,top_sqnr,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_linearization,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_deskew_sign,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_linearization_wide,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_interference,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_linearization_padded,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_robustness,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_est_basic_large,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_est_basic_small,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_lin_fitted,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_est_robust,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_est_wrap_burst,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_est_weak_burst,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_est_review,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_est_reset,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_est_no_basis,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_size_alternate,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_size_mix,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_small_length_change,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_overrun,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_flag_storm,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_irq_clear,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_single_sample,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_slow_response,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_data_first,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_reset_waits,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_input_wait,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_basis_unwritten,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_addr_wrap,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_frame_full,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_slot_tail,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_slot_tail_small,small,$(TOP_TIMEOUT)))

# Chirps at any spacing and basis banks used only when LOADED
$(eval $(call top_case,top_seq_glitch,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_seq_glitch_small,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_seq_short_chirps,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_seq_short_small,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_basis_partial,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_basis_partial_large,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_basis_switch,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_basis_switch_small,small,$(TOP_TIMEOUT)))

# Back-end slots released while the tail of a chirp's last block is in bin
# selection
$(eval $(call top_case,top_slot_release_large,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_slot_release_small,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_slot_release_sweep,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_slot_release_sweep_small,small,$(TOP_TIMEOUT)))

# ============================================================================
# Further seeds
# ============================================================================

# Seed 2 of each case whose pre-step and runs take under a minute together.
# Three cases pass that on the simulator named sim only, so their second seed
# runs there alone. The second seed of top_robustness is its seed 5 below.
$(eval $(call top_case_seed,top_basic_small,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_small_sizes,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_basic_large,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_sizes,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_flags,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_regs,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_mem_errors,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_long_stall,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_reset,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_throughput,large,2400,2,sim))
$(eval $(call top_case_seed,top_sqnr,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_linearization,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_deskew_sign,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_linearization_wide,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_interference,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_linearization_padded,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_est_basic_large,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_est_basic_small,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_lin_fitted,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_est_robust,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_est_wrap_burst,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_est_weak_burst,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_est_review,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_est_reset,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_est_no_basis,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_size_alternate,large,$(TOP_TIMEOUT),2,sim))
$(eval $(call top_case_seed,top_size_mix,large,$(TOP_TIMEOUT),2,sim))
$(eval $(call top_case_seed,top_small_length_change,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_overrun,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_flag_storm,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_irq_clear,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_single_sample,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_slow_response,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_reset_waits,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_input_wait,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_data_first,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_basis_unwritten,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_addr_wrap,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_seq_glitch,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_seq_glitch_small,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_seq_short_chirps,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_seq_short_small,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_basis_partial,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_basis_partial_large,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_basis_switch,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_basis_switch_small,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_slot_release_large,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_slot_release_small,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_slot_release_sweep,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_slot_release_sweep_small,small,$(TOP_TIMEOUT),2))

# Seeds on which a case failed, kept as they were found, and seeds 4 and 5 of
# the reference burst case
$(eval $(call top_case_seed,top_linearization_wide,large,$(TOP_TIMEOUT),3))
$(eval $(call top_case_seed,top_interference,large,$(TOP_TIMEOUT),3))
$(eval $(call top_case_seed,top_est_wrap_burst,large,$(TOP_TIMEOUT),3))
$(eval $(call top_case_seed,top_est_wrap_burst,large,$(TOP_TIMEOUT),4))
$(eval $(call top_case_seed,top_est_wrap_burst,large,$(TOP_TIMEOUT),5))
$(eval $(call top_case_seed,top_robustness,large,$(TOP_TIMEOUT),5))

# ============================================================================
# Control interface points
# ============================================================================

$(eval $(call top_case,top_ctrl_points,small,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_pool_late,large,$(TOP_TIMEOUT)))
$(eval $(call top_case,top_size_mix512,large,$(TOP_TIMEOUT)))

# Seed 2 of the cases above. top_size_mix512 took 86 s on both simulators and
# 46 s on the simulator named sim alone, so like its siblings its second seed
# runs there only.
$(eval $(call top_case_seed,top_ctrl_points,small,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_pool_late,large,$(TOP_TIMEOUT),2))
$(eval $(call top_case_seed,top_size_mix512,large,$(TOP_TIMEOUT),2,sim))
