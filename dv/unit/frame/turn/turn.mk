# ----------------------------------------------------------------------------
# turn.mk : unit tests of the corner turn
# ----------------------------------------------------------------------------

TURN_FILES := -f rtl/hrs_frame.f -f rtl/hrs_frame_checkers.f dv/unit/frame/turn/tb_turn.sv
TURN_GEN   := python3 dv/unit/frame/turn/gen_turn.py

TESTS += turn_large
turn_large_TOP   := tb_turn_large
turn_large_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_large.sv
turn_large_PRE   := $(TURN_GEN) --build large --jobs full --seed 31 --out @TEST@
turn_large_ARGS  := +seed=31 +stall=20 +cases=@TEST@
turn_large_DUT   := hrs_corner_turn

TESTS += turn_small
turn_small_TOP   := tb_turn_small
turn_small_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_small.sv
turn_small_PRE   := $(TURN_GEN) --build small --jobs full --seed 32 --out @TEST@
turn_small_ARGS  := +seed=32 +stall=20 +cases=@TEST@
turn_small_DUT   := hrs_corner_turn

TESTS += turn_large_stall
turn_large_stall_TOP   := tb_turn_large
turn_large_stall_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_large.sv
turn_large_stall_PRE   := $(TURN_GEN) --build large --jobs stall --seed 33 --out @TEST@
turn_large_stall_ARGS  := +seed=33 +stall=70 +cases=@TEST@
turn_large_stall_DUT   := hrs_corner_turn

TESTS += turn_small_stall
turn_small_stall_TOP   := tb_turn_small
turn_small_stall_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_small.sv
turn_small_stall_PRE   := $(TURN_GEN) --build small --jobs stall --seed 34 --out @TEST@
turn_small_stall_ARGS  := +seed=34 +stall=70 +cases=@TEST@
turn_small_stall_DUT   := hrs_corner_turn

TESTS += turn_large_rate
turn_large_rate_TOP   := tb_turn_large
turn_large_rate_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_large.sv
turn_large_rate_PRE   := $(TURN_GEN) --build large --jobs rate --seed 35 --out @TEST@
turn_large_rate_ARGS  := +seed=35 +stall=0 +no_bubbles +cases=@TEST@
turn_large_rate_DUT   := hrs_corner_turn

TESTS += turn_large_modes
turn_large_modes_TOP   := tb_turn_large
turn_large_modes_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_large.sv
turn_large_modes_PRE   := $(TURN_GEN) --build large --jobs modes --seed 41 --out @TEST@
turn_large_modes_ARGS  := +seed=41 +stall=20 +cases=@TEST@
turn_large_modes_DUT   := hrs_corner_turn

TESTS += turn_small_modes
turn_small_modes_TOP   := tb_turn_small
turn_small_modes_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_small.sv
turn_small_modes_PRE   := $(TURN_GEN) --build small --jobs modes --seed 42 --out @TEST@
turn_small_modes_ARGS  := +seed=42 +stall=20 +cases=@TEST@
turn_small_modes_DUT   := hrs_corner_turn

TESTS += turn_large_modes_stall
turn_large_modes_stall_TOP   := tb_turn_large
turn_large_modes_stall_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_large.sv
turn_large_modes_stall_PRE   := $(TURN_GEN) --build large --jobs modes_stall --seed 43 --out @TEST@
turn_large_modes_stall_ARGS  := +seed=43 +stall=70 +cases=@TEST@
turn_large_modes_stall_DUT   := hrs_corner_turn

TESTS += turn_small_modes_stall
turn_small_modes_stall_TOP   := tb_turn_small
turn_small_modes_stall_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_small.sv
turn_small_modes_stall_PRE   := $(TURN_GEN) --build small --jobs modes_stall --seed 44 --out @TEST@
turn_small_modes_stall_ARGS  := +seed=44 +stall=70 +cases=@TEST@
turn_small_modes_stall_DUT   := hrs_corner_turn

TESTS += turn_large_tdm_rate
turn_large_tdm_rate_TOP   := tb_turn_large
turn_large_tdm_rate_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_large.sv
turn_large_tdm_rate_PRE   := $(TURN_GEN) --build large --jobs tdm_rate --seed 45 --out @TEST@
turn_large_tdm_rate_ARGS  := +seed=45 +stall=0 +no_bubbles +cases=@TEST@
turn_large_tdm_rate_DUT   := hrs_corner_turn

TESTS += turn_large_reset
turn_large_reset_TOP   := tb_turn_large
turn_large_reset_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_large.sv
turn_large_reset_PRE   := $(TURN_GEN) --build large --jobs reset --seed 46 --out @TEST@
turn_large_reset_ARGS  := +seed=46 +stall=30 +cases=@TEST@
turn_large_reset_DUT   := hrs_corner_turn

TESTS += turn_small_reset
turn_small_reset_TOP   := tb_turn_small
turn_small_reset_FILES := $(TURN_FILES) dv/unit/frame/turn/tb_turn_small.sv
turn_small_reset_PRE   := $(TURN_GEN) --build small --jobs reset --seed 47 --out @TEST@
turn_small_reset_ARGS  := +seed=47 +stall=30 +cases=@TEST@
turn_small_reset_DUT   := hrs_corner_turn
