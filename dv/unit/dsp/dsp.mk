# ----------------------------------------------------------------------------
# dsp.mk : tests of the rotation units
# ----------------------------------------------------------------------------

DSP_FILES    ?= -f rtl/hrs.f -f rtl/hrs_checkers.f
DSP_TB_FILES  = $(DSP_FILES) dv/unit/dsp/tb_dsp_harness.sv
DSP_GEN      := python3 dv/unit/dsp/gen_dsp.py

# ============================================================================
# Sine and cosine generator
# ============================================================================

TESTS += dsp_sincos
dsp_sincos_TOP   := tb_dsp_sincos
dsp_sincos_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_sincos.sv
dsp_sincos_PRE   := $(DSP_GEN) sincos @TEST@ --seed 21 --count 200000 \
                    && python3 dv/unit/dsp/compare_model.py > @TEST@/compare_model.log
dsp_sincos_ARGS  := +seed=21 +vectors=@TEST@
dsp_sincos_DUT   := hrs_sincos

# ============================================================================
# Compensator
# ============================================================================

TESTS += dsp_compensate_step1
dsp_compensate_step1_TOP   := tb_dsp_compensate_step1
dsp_compensate_step1_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_compensate.sv
dsp_compensate_step1_PRE   := $(DSP_GEN) compensate @TEST@ --normalize --seed 22 --count 24
dsp_compensate_step1_ARGS  := +seed=22 +vectors=@TEST@
dsp_compensate_step1_DUT   := hrs_compensate

TESTS += dsp_compensate_step3
dsp_compensate_step3_TOP   := tb_dsp_compensate_step3
dsp_compensate_step3_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_compensate.sv
dsp_compensate_step3_PRE   := $(DSP_GEN) compensate @TEST@ --step3 --seed 23 --count 24
dsp_compensate_step3_ARGS  := +seed=23 +vectors=@TEST@
dsp_compensate_step3_DUT   := hrs_compensate

TESTS += dsp_compensate_small
dsp_compensate_small_TOP   := tb_dsp_compensate_small
dsp_compensate_small_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_compensate.sv
dsp_compensate_small_PRE   := $(DSP_GEN) compensate @TEST@ --normalize --lanes 1 --log2-nmax 10 --seed 24 --count 16
dsp_compensate_small_ARGS  := +seed=24 +stall=50 +vectors=@TEST@
dsp_compensate_small_DUT   := hrs_compensate

# ============================================================================
# Deskew
# ============================================================================

TESTS += dsp_deskew_large
dsp_deskew_large_TOP   := tb_dsp_deskew_large
dsp_deskew_large_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_deskew.sv
dsp_deskew_large_PRE   := $(DSP_GEN) deskew @TEST@ --seed 25 --count 20
dsp_deskew_large_ARGS  := +seed=25 +vectors=@TEST@
dsp_deskew_large_DUT   := hrs_deskew

TESTS += dsp_deskew_small
dsp_deskew_small_TOP   := tb_dsp_deskew_small
dsp_deskew_small_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_deskew.sv
dsp_deskew_small_PRE   := $(DSP_GEN) deskew @TEST@ --lanes 1 --log2-nmax 10 --seed 26 --count 16
dsp_deskew_small_ARGS  := +seed=26 +stall=50 +vectors=@TEST@
dsp_deskew_small_DUT   := hrs_deskew

# ============================================================================
# Window
# ============================================================================

TESTS += dsp_window_large
dsp_window_large_TOP   := tb_dsp_window_large
dsp_window_large_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_window.sv
dsp_window_large_PRE   := $(DSP_GEN) window @TEST@ --seed 27 --count 16
dsp_window_large_ARGS  := +seed=27 +vectors=@TEST@
dsp_window_large_DUT   := hrs_window

TESTS += dsp_window_small
dsp_window_small_TOP   := tb_dsp_window_small
dsp_window_small_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_window.sv
dsp_window_small_PRE   := $(DSP_GEN) window @TEST@ --lanes 1 --log2-nmax 10 --seed 28 --count 16
dsp_window_small_ARGS  := +seed=28 +stall=50 +vectors=@TEST@
dsp_window_small_DUT   := hrs_window

# ============================================================================
# Bin selection
# ============================================================================

TESTS += dsp_bin_select_large
dsp_bin_select_large_TOP   := tb_dsp_bin_select_large
dsp_bin_select_large_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_bin_select.sv
dsp_bin_select_large_PRE   := $(DSP_GEN) bin_select @TEST@ --seed 29 --count 16
dsp_bin_select_large_ARGS  := +seed=29 +vectors=@TEST@
dsp_bin_select_large_DUT   := hrs_bin_select

TESTS += dsp_bin_select_small
dsp_bin_select_small_TOP   := tb_dsp_bin_select_small
dsp_bin_select_small_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_bin_select.sv
dsp_bin_select_small_PRE   := $(DSP_GEN) bin_select @TEST@ --lanes 1 --log2-nmax 10 --seed 30 --count 16
dsp_bin_select_small_ARGS  := +seed=30 +stall=50 +vectors=@TEST@
dsp_bin_select_small_DUT   := hrs_bin_select

TESTS += dsp_bin_select_rewrite_large
dsp_bin_select_rewrite_large_TOP   := tb_dsp_bin_select_large
dsp_bin_select_rewrite_large_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_bin_select.sv
dsp_bin_select_rewrite_large_PRE   := $(DSP_GEN) bin_select @TEST@ --rewrite --seed 31 --count 16
dsp_bin_select_rewrite_large_ARGS  := +seed=31 +vectors=@TEST@
dsp_bin_select_rewrite_large_DUT   := hrs_bin_select

TESTS += dsp_bin_select_rewrite_small
dsp_bin_select_rewrite_small_TOP   := tb_dsp_bin_select_small
dsp_bin_select_rewrite_small_FILES := $(DSP_TB_FILES) dv/unit/dsp/tb_dsp_bin_select.sv
dsp_bin_select_rewrite_small_PRE   := $(DSP_GEN) bin_select @TEST@ --rewrite --lanes 1 --log2-nmax 10 --seed 32 --count 16
dsp_bin_select_rewrite_small_ARGS  := +seed=32 +stall=50 +vectors=@TEST@
dsp_bin_select_rewrite_small_DUT   := hrs_bin_select
