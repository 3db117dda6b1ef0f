# ----------------------------------------------------------------------------
# rotate.mk : unit tests of the TDM rotation, both builds
# ----------------------------------------------------------------------------

ROTATE_FILES := -f rtl/hrs_frame.f -f rtl/hrs_frame_checkers.f dv/unit/frame/rotate/tb_rotate.sv
ROTATE_REF   := python3 dv/unit/frame/rotate/rotate_ref.py

# Every T at N_D = 16, 512 and one between, and plain and DDMA jobs
TESTS += rotate_large
rotate_large_TOP   := tb_rotate_large
rotate_large_FILES := $(ROTATE_FILES) dv/unit/frame/rotate/tb_rotate_large.sv
rotate_large_PRE   := $(ROTATE_REF) --lanes 2 --plan full --seed 61 --out @TEST@
rotate_large_ARGS  := +seed=61 +stall=10 +bubble=5 +cases=@TEST@
rotate_large_DUT   := hrs_tdm_rotate

TESTS += rotate_small
rotate_small_TOP   := tb_rotate_small
rotate_small_FILES := $(ROTATE_FILES) dv/unit/frame/rotate/tb_rotate_small.sv
rotate_small_PRE   := $(ROTATE_REF) --lanes 1 --plan full --seed 62 --out @TEST@
rotate_small_ARGS  := +seed=62 +stall=10 +bubble=5 +cases=@TEST@
rotate_small_DUT   := hrs_tdm_rotate

# Short jobs of every mode under heavy stalls and resets with bins in flight
TESTS += rotate_large_stall
rotate_large_stall_TOP   := tb_rotate_large
rotate_large_stall_FILES := $(ROTATE_FILES) dv/unit/frame/rotate/tb_rotate_large.sv
rotate_large_stall_PRE   := $(ROTATE_REF) --lanes 2 --plan short --seed 63 --out @TEST@
rotate_large_stall_ARGS  := +seed=63 +stall=60 +bubble=30 +reset_every=397 +cases=@TEST@
rotate_large_stall_DUT   := hrs_tdm_rotate

TESTS += rotate_small_stall
rotate_small_stall_TOP   := tb_rotate_small
rotate_small_stall_FILES := $(ROTATE_FILES) dv/unit/frame/rotate/tb_rotate_small.sv
rotate_small_stall_PRE   := $(ROTATE_REF) --lanes 1 --plan short --seed 64 --out @TEST@
rotate_small_stall_ARGS  := +seed=64 +stall=60 +bubble=30 +reset_every=397 +cases=@TEST@
rotate_small_stall_DUT   := hrs_tdm_rotate
