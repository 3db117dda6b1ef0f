# ----------------------------------------------------------------------------
# fe.mk : tests of the ingest, conditioner, chirp timing and chirp buffer
# ----------------------------------------------------------------------------

FE_FILES := -f rtl/hrs.f -f rtl/hrs_checkers.f

# Conditioner against the Python reference, both reference-lane builds
TESTS += fe_condition
fe_condition_TOP     := tb_fe_condition
fe_condition_FILES   := $(FE_FILES) dv/unit/fe/tb_fe_condition.sv
fe_condition_PRE     := python3 dv/unit/fe/cond_ref.py --seed 21 --cycles 20000 --out @TEST@
fe_condition_ARGS    := +seed=21 +vectors=@TEST@
fe_condition_DUT     := hrs_condition
fe_condition_TIMEOUT := 300

# Ingest, chirp timing, conditioner and chirp buffer, one scenario a test, all
# from one build of the testbench on Verilator
fe_tb_frontend_SHARED_TOP   := tb_fe_frontend
fe_tb_frontend_SHARED_FILES := $(FE_FILES) dv/unit/fe/tb_fe_frontend.sv

# $(1) test, $(2) plusargs of its scenario
define fe_frontend_test
TESTS += $(1)
$(1)_TOP     := tb_fe_frontend
$(1)_FILES   := $(FE_FILES) dv/unit/fe/tb_fe_frontend.sv
$(1)_ARGS    := +seed=31 $(2)
$(1)_DUT     := hrs_ingest hrs_condition hrs_chirp_timing hrs_chirp_records hrs_chirp_buffer
$(1)_SHARED  := fe_tb_frontend
$(1)_TIMEOUT := 600
endef

# Flag and pool scenarios
$(eval $(call fe_frontend_test,fe_frontend,))

# Chirp buffer overrun: 2,047, 1 and 2,047 samples with the back end stalled
$(eval $(call fe_frontend_test,fe_overrun,+scenario=overrun))

# Chirps opened after ENABLE ended their frame, below and at COUNT
$(eval $(call fe_frontend_test,fe_enable_drop,+scenario=enable_drop))

# A frame start with descriptors queued and the frame table full, then one
# after the table has room
$(eval $(call fe_frontend_test,fe_frame_full,+scenario=frame_full))

# Stray beats after a guard close, next chirp open before their records
$(eval $(call fe_frontend_test,fe_stray_open,+scenario=stray_open))

# Table banks in use in each cycle around a chirp pulse
$(eval $(call fe_frontend_test,fe_table_claim,+scenario=table_claim))

# ENABLE written at a pulse, CLIP of dropped chirps, a chirp closing as the
# oldest leaves the record queue, pool room freed before the next chirp
$(eval $(call fe_frontend_test,fe_control_points,+scenario=control_points))
