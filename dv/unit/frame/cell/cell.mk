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
