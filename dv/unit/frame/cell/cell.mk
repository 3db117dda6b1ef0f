# ----------------------------------------------------------------------------
# cell.mk : cell buffer unit tests, both builds
# ----------------------------------------------------------------------------

# ============================================================================
# Files
# ============================================================================

CELL_FILES := -f rtl/hrs_frame.f -f rtl/hrs_frame_checkers.f \
              rtl/checkers/hrs_fifo_checker.sv rtl/checkers/hrs_ram_checker.sv \
              dv/unit/frame/cell/tb_cell_buffer.sv

CELL_REF   := python3 dv/unit/frame/cell/cell_ref.py
CELL_IO    := +stim=@TEST@/stim.txt +expect=@TEST@/expect.txt

CELL_LARGE := --channels 16 --lanes 2
CELL_SMALL := --channels 4 --lanes 1

# ============================================================================
# Tests
# ============================================================================

# $(1) test, $(2) build, $(3) reference options, $(4) seed, $(5) ready
# percent, $(6) further testbench plusargs
define cell_test
TESTS += $(1)
$(1)_TOP     := tb_cell_$(2)
$(1)_FILES   := $(CELL_FILES) dv/unit/frame/cell/tb_cell_$(2).sv
$(1)_ARGS    := +seed=$(4) +ready=$(5) $(6) $(CELL_IO)
$(1)_PRE     := $(CELL_REF) $(3) --seed $(4) --out @TEST@
$(1)_DUT     := hrs_cell_buffer
$(1)_TIMEOUT := 300
endef

# Random words, full-scale and zero rows, bin gaps and ready stalls
$(eval $(call cell_test,cell_large,large,$(CELL_LARGE),71,70))
$(eval $(call cell_test,cell_small,small,$(CELL_SMALL),72,70))

# Ready one clock in five and no bin gaps, so both halves fill and the
# Doppler path must stop
$(eval $(call cell_test,cell_stall_large,large,$(CELL_LARGE) --max-gap 0 --extra-jobs 0,73,20,+min_stop=1000))
$(eval $(call cell_test,cell_stall_small,small,$(CELL_SMALL) --max-gap 0 --extra-jobs 0,74,20,+min_stop=1000))

# TDM and DDMA jobs among plain ones: T = 3 and 12 at the largest N_D,
# DDMA T = 4, B = 8 and T = 1, B = 2 (W = 256) at N_D = 512, T = 12, B = 16
# down to W = 1, tables not the identity, target, equal-power and zero rows
$(eval $(call cell_test,cell_modes_large,large,$(CELL_LARGE) --modes all,75,70))
$(eval $(call cell_test,cell_modes_small,small,$(CELL_SMALL) --modes all,76,70))

# The same with ready one clock in five and no bin gaps
$(eval $(call cell_test,cell_modes_stall_large,large,$(CELL_LARGE) --modes all --max-gap 0 --extra-jobs 0,77,20,+min_stop=1000))
$(eval $(call cell_test,cell_modes_stall_small,small,$(CELL_SMALL) --modes all --max-gap 0 --extra-jobs 0,78,20,+min_stop=1000))

# Resets inside a DDMA and a TDM job, with rows in flight
$(eval $(call cell_test,cell_reset_large,large,$(CELL_LARGE) --modes all --resets,79,60))
$(eval $(call cell_test,cell_reset_small,small,$(CELL_SMALL) --modes all --resets,80,60))

# The throughput jobs and DDMA rows of the longest band choice, back to
# back with ready always high: the Doppler path must never stop
$(eval $(call cell_test,cell_rate_large,large,$(CELL_LARGE) --modes rate --max-gap 0,81,100,+max_stop=0))
$(eval $(call cell_test,cell_rate_small,small,$(CELL_SMALL) --modes rate --max-gap 0,82,100,+max_stop=0))
