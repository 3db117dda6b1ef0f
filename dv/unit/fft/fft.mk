# ----------------------------------------------------------------------------
# fft.mk : FFT engine unit tests, three engines in two builds
# ----------------------------------------------------------------------------

# ============================================================================
# Files
# ============================================================================

FFT_RTL := rtl/hrs_fft_twiddle_rom.sv rtl/hrs_fft_tag_delay.sv rtl/hrs_fft_delay.sv \
           rtl/hrs_fft_bf_stage.sv rtl/hrs_fft_twiddle_mult.sv rtl/hrs_fft_reorder.sv \
           rtl/hrs_fft_peak.sv rtl/hrs_fft_normalize.sv rtl/hrs_fft_round.sv rtl/hrs_fft.sv

# The engine's files are added here only while the shared lists lack them
FFT_FILES := -f rtl/hrs.f -f rtl/hrs_checkers.f \
             $(if $(shell grep -s hrs_fft.sv rtl/hrs.f),,$(FFT_RTL)) \
             $(if $(shell grep -s hrs_fft_checker.sv rtl/hrs_checkers.f),,rtl/checkers/hrs_fft_tag_checker.sv rtl/checkers/hrs_fft_checker.sv) \
             dv/unit/fft/tb_fft.sv

FFT_GEN   := python3 dv/unit/fft/gen_vectors.py
FFT_CHECK := python3 dv/unit/fft/check.py --cases @TEST@/cases.json --dump @RUN@/dump.txt
FFT_IO    = +stim=@TEST@/stim.txt +expect=@TEST@/expect.txt +dump=@RUN@/dump.txt

FFT_LARGE := --lanes 2 --log2-nmax 11
FFT_SMALL := --lanes 1 --log2-nmax 10
FFT_BFP   := --w-in 22 --w-out 22 --fixed 0
FFT_FIXED := --w-in 29 --w-out 32 --fixed 1

# ============================================================================
# Every size, every stimulus kind, one engine each
# ============================================================================

# $(1) test, $(2) top, $(3) generator options, $(4) seed, $(5) stall percent,
# $(6) further testbench plusargs
define fft_test
TESTS += $(1)
$(1)_TOP     := $(2)
$(1)_FILES   := $(FFT_FILES) dv/unit/fft/$(2).sv
$(1)_ARGS    := +seed=$(4) +stall=$(5) $(6) $(FFT_IO)
$(1)_PRE     := $(FFT_GEN) $(3) --seed $(4) --out @TEST@
$(1)_POST    := $(FFT_CHECK)
$(1)_DUT     := hrs_fft
$(1)_TIMEOUT := 600
endef

$(eval $(call fft_test,fft_fwd_large,tb_fft_fwd_large,$(FFT_LARGE) $(FFT_BFP) --inverse 0,41,20))
$(eval $(call fft_test,fft_inv_large,tb_fft_inv_large,$(FFT_LARGE) $(FFT_BFP) --inverse 1,42,20))
$(eval $(call fft_test,fft_fixed_large,tb_fft_fixed_large,$(FFT_LARGE) $(FFT_FIXED) --inverse 0,43,20))
$(eval $(call fft_test,fft_fwd_small,tb_fft_fwd_small,$(FFT_SMALL) $(FFT_BFP) --inverse 0,44,20))
$(eval $(call fft_test,fft_inv_small,tb_fft_inv_small,$(FFT_SMALL) $(FFT_BFP) --inverse 1,45,20))
$(eval $(call fft_test,fft_fixed_small,tb_fft_fixed_small,$(FFT_SMALL) $(FFT_FIXED) --inverse 0,46,20))

# ============================================================================
# Size changes after drain, heavy stalls, repeated blocks
# ============================================================================

$(eval $(call fft_test,fft_sizes_large,tb_fft_fwd_large,$(FFT_LARGE) $(FFT_BFP) --inverse 0 --sizes 11:8:10:9:11:8 --kinds random_full:rotation_tone:impulse:zero --repeat 2,47,60,+drain))
$(eval $(call fft_test,fft_sizes_small,tb_fft_inv_small,$(FFT_SMALL) $(FFT_BFP) --inverse 1 --sizes 10:8:9:10:8 --kinds random_full:rotation_tone:small_random --repeat 2,48,0,+drain))

# ============================================================================
# Size changes without drain, at exactly the least gap
# ============================================================================

# Back-to-back mixed sizes, falls of every size difference, rises with no
# gap, and N1 > N2 < N3 triples. The first blocks are small, so they pass the
# RAM delay lines before each has filled once after reset.
FFT_MIX_LARGE := 8x3:11:8:10:9:8:11:9:10:8:11:10:8:9:11:11:8x2:10:10:9:9:8:11
FFT_MIX_SMALL := 8x3:10:8:9:8:10:9:10:8:8:9:9:10:10:8

$(eval $(call fft_test,fft_mixed_fwd_large,tb_fft_fwd_large,$(FFT_LARGE) $(FFT_BFP) --inverse 0 --sequence $(FFT_MIX_LARGE) --gaps minimal,51,0))
$(eval $(call fft_test,fft_mixed_inv_large,tb_fft_inv_large,$(FFT_LARGE) $(FFT_BFP) --inverse 1 --sequence $(FFT_MIX_LARGE) --gaps minimal,52,30))
$(eval $(call fft_test,fft_mixed_fixed_large,tb_fft_fixed_large,$(FFT_LARGE) $(FFT_FIXED) --inverse 0 --sequence $(FFT_MIX_LARGE) --gaps minimal,53,30))
$(eval $(call fft_test,fft_mixed_fwd_small,tb_fft_fwd_small,$(FFT_SMALL) $(FFT_BFP) --inverse 0 --sequence $(FFT_MIX_SMALL) --gaps minimal,54,30))
$(eval $(call fft_test,fft_mixed_inv_small,tb_fft_inv_small,$(FFT_SMALL) $(FFT_BFP) --inverse 1 --sequence $(FFT_MIX_SMALL) --gaps minimal,55,0))
$(eval $(call fft_test,fft_mixed_fixed_small,tb_fft_fixed_small,$(FFT_SMALL) $(FFT_FIXED) --inverse 0 --sequence $(FFT_MIX_SMALL) --gaps minimal,56,30))

# Runs of the smallest size after the largest. A block of 256 is inside an
# engine for L(8) + 255 advances, so eleven are inside at once in the large
# build and seven in the small one.
$(eval $(call fft_test,fft_runs_large,tb_fft_fwd_large,$(FFT_LARGE) $(FFT_BFP) --inverse 0 --sequence 11:8x16:11:8x12 --gaps minimal,57,20,+min_inside=11))
$(eval $(call fft_test,fft_runs_fixed_small,tb_fft_fixed_small,$(FFT_SMALL) $(FFT_FIXED) --inverse 0 --sequence 10:8x12:10:8x8 --gaps minimal,58,20,+min_inside=7))

# Random gaps above the least, mixed sizes
$(eval $(call fft_test,fft_mixed_random_large,tb_fft_inv_large,$(FFT_LARGE) $(FFT_BFP) --inverse 1 --sequence $(FFT_MIX_LARGE):$(FFT_MIX_LARGE),59,40))

# A reset while unchecked blocks fill every delay line, then mixed sizes
$(eval $(call fft_test,fft_reset_large,tb_fft_fwd_large,$(FFT_LARGE) $(FFT_BFP) --inverse 0 --sequence 11:8:10:8x4:9:11:8 --gaps minimal,60,20,+reset_at=2))
$(eval $(call fft_test,fft_reset_small,tb_fft_inv_small,$(FFT_SMALL) $(FFT_BFP) --inverse 1 --sequence 10:8:9:8x4:10:8 --gaps minimal,61,20,+reset_at=2))

# ============================================================================
# Doppler instance, 16 to 512 points, fixed mode
# ============================================================================

# The window output stays below 2^23 in magnitude (Frame Processor Interface
# Datasheet, section 3.2), which the stimulus keeps to. check.py also
# compares every block with numpy.fft within the rounding budget.
FFT_DOP_LARGE := --lanes 2 --log2-nmax 9 --log2-nmin 4
FFT_DOP_SMALL := --lanes 1 --log2-nmax 9 --log2-nmin 4
FFT_DOP       := --w-in 25 --w-out 32 --fixed 1 --inverse 0 --full-scale-bits 23
FFT_DOP_MIX   := 4x3:9:4:8:5:7:6:4:9:5:8:6:7:4:9:9:4x2:8:8:6:6:5:5:7:7:4

# $(1) test, $(2) top, $(3) generator options, $(4) seed, $(5) stall percent,
# $(6) further testbench plusargs
define fft_dop_test
TESTS += $(1)
$(1)_TOP     := $(2)
$(1)_FILES   := rtl/hrs_frame_pkg.sv $(FFT_FILES) dv/unit/fft/$(2).sv
$(1)_ARGS    := +seed=$(4) +stall=$(5) $(6) $(FFT_IO)
$(1)_PRE     := $(FFT_GEN) $(3) $(FFT_DOP) --seed $(4) --out @TEST@
$(1)_POST    := $(FFT_CHECK) --numpy-budget
$(1)_DUT     := hrs_fft
$(1)_TIMEOUT := 300
endef

$(eval $(call fft_dop_test,fft_doppler_large,tb_fft_doppler_large,$(FFT_DOP_LARGE) --repeat 2,62,20))
$(eval $(call fft_dop_test,fft_doppler_small,tb_fft_doppler_small,$(FFT_DOP_SMALL) --repeat 2,63,20))
$(eval $(call fft_dop_test,fft_doppler_mixed_large,tb_fft_doppler_large,$(FFT_DOP_LARGE) --sequence $(FFT_DOP_MIX) --gaps minimal,64,30))
$(eval $(call fft_dop_test,fft_doppler_mixed_small,tb_fft_doppler_small,$(FFT_DOP_SMALL) --sequence $(FFT_DOP_MIX) --gaps minimal,65,0))

# Runs of 16-point blocks after a 512-point block: 37 are inside at once,
# which needs the 64-entry sideband queue
$(eval $(call fft_dop_test,fft_doppler_runs_large,tb_fft_doppler_large,$(FFT_DOP_LARGE) --sequence 9:4x48:9:4x40 --gaps minimal,66,0,+min_inside=37))
