# ----------------------------------------------------------------------------
# system.mk : range and frame processors on one memory
# ----------------------------------------------------------------------------

# ============================================================================
# Testbench files
# ============================================================================

# The range processor's lists hold every shared file and checker, so the
# frame side adds its package, its units and the checkers of its own list
# that the range list lacks. A checker compiled twice binds twice.
system_list_files = $(filter-out -f,$(shell grep -v '^[[:space:]]*//' $(1)))
SYSTEM_FRAME_CHECKERS := $(filter-out $(call system_list_files,rtl/hrs_checkers.f), \
    $(call system_list_files,rtl/hrs_frame_checkers.f))

SYSTEM_TB_FILES := -f rtl/hrs.f -f rtl/hrs_checkers.f \
    rtl/hrs_frame_pkg.sv -f rtl/hrs_frame_units.f $(SYSTEM_FRAME_CHECKERS) \
    dv/tb/hrs_tb_pkg.sv \
    dv/tb/hrs_axis_bfm.sv \
    dv/tb/hrs_seq_bfm.sv \
    dv/tb/hrs_apb_bfm.sv \
    dv/tb/hrs_axi_mem_checker.sv \
    dv/tb/hrs_port_checker.sv \
    dv/frame/hrs_frame_tb_pkg.sv \
    dv/frame/hrs_frame_port_checker.sv \
    dv/frame/hrs_frame_axi_mem.sv \
    dv/frame/hrs_frame_host.sv \
    dv/frame/hrs_system_tb_top.sv

SYSTEM_SEED    ?= 1
SYSTEM_TIMEOUT ?= 900

system_tb_large_SHARED_TOP   := hrs_system_tb_top
system_tb_large_SHARED_FILES := $(SYSTEM_TB_FILES)
system_tb_small_SHARED_TOP   := hrs_system_tb_top
system_tb_small_SHARED_FILES := +define+HRS_SMALL $(SYSTEM_TB_FILES)

# ============================================================================
# Case declaration
# ============================================================================

# $(1) case name, $(2) build, $(3) wall-clock limit in s, $(4) seed. Both
# models judge the run: the range checker on the range case, the frame
# checker on the frame case.
define system_case
TESTS += $(1)
$(1)_TOP     := hrs_system_tb_top
$(1)_FILES   := $(if $(filter small,$(2)),+define+HRS_SMALL) $(SYSTEM_TB_FILES)
$(1)_SHARED  := system_tb_$(2)
$(1)_ARGS    := +seed=$(4) +case=@TEST@/case/range +frame_case=@TEST@/case/frame +run=@RUN@
$(1)_PRE     := python3 dv/frame/gen_system_case.py --case $(1) --seed $(4) --out @TEST@/case
$(1)_POST    := python3 dv/model/check_case.py --case @TEST@/case/range --run @RUN@ && python3 dv/model/check_frame_case.py --case @TEST@/case/frame --run @RUN@
$(1)_DUT     := hrs_top hrs_frame_top
$(1)_TIMEOUT := $(3)
endef

# ============================================================================
# Cases
# ============================================================================

$(eval $(call system_case,system_basic_small,small,$(SYSTEM_TIMEOUT),$(SYSTEM_SEED)))
$(eval $(call system_case,system_basic_large,large,$(SYSTEM_TIMEOUT),$(SYSTEM_SEED)))
$(eval $(call system_case,system_tdm_small,small,$(SYSTEM_TIMEOUT),$(SYSTEM_SEED)))
$(eval $(call system_case,system_tdm_large,large,$(SYSTEM_TIMEOUT),$(SYSTEM_SEED)))
$(eval $(call system_case,system_range_reset_done_small,small,$(SYSTEM_TIMEOUT),$(SYSTEM_SEED)))
$(eval $(call system_case,system_range_reset_done_large,large,$(SYSTEM_TIMEOUT),$(SYSTEM_SEED)))
$(eval $(call system_case,system_range_reset_near_small,small,$(SYSTEM_TIMEOUT),$(SYSTEM_SEED)))
$(eval $(call system_case,system_range_reset_near_large,large,$(SYSTEM_TIMEOUT),$(SYSTEM_SEED)))
