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

# Ingest, chirp timing, conditioner and chirp buffer, flag and pool scenarios
TESTS += fe_frontend
fe_frontend_TOP     := tb_fe_frontend
fe_frontend_FILES   := $(FE_FILES) dv/unit/fe/tb_fe_frontend.sv
fe_frontend_ARGS    := +seed=31
fe_frontend_DUT     := hrs_ingest hrs_condition hrs_chirp_timing hrs_chirp_records hrs_chirp_buffer
fe_frontend_TIMEOUT := 600

# Chirp buffer overrun: 2,047, 1 and 2,047 samples with the back end stalled
TESTS += fe_overrun
fe_overrun_TOP     := tb_fe_frontend
fe_overrun_FILES   := $(FE_FILES) dv/unit/fe/tb_fe_frontend.sv
fe_overrun_ARGS    := +seed=31 +scenario=overrun
fe_overrun_DUT     := hrs_ingest hrs_condition hrs_chirp_timing hrs_chirp_records hrs_chirp_buffer
fe_overrun_TIMEOUT := 600

# Chirps opened after ENABLE ended their frame, below and at COUNT
TESTS += fe_enable_drop
fe_enable_drop_TOP     := tb_fe_frontend
fe_enable_drop_FILES   := $(FE_FILES) dv/unit/fe/tb_fe_frontend.sv
fe_enable_drop_ARGS    := +seed=31 +scenario=enable_drop
fe_enable_drop_DUT     := hrs_ingest hrs_condition hrs_chirp_timing hrs_chirp_records hrs_chirp_buffer
fe_enable_drop_TIMEOUT := 600

# Stray beats after a guard close, next chirp open before their records
TESTS += fe_stray_open
fe_stray_open_TOP     := tb_fe_frontend
fe_stray_open_FILES   := $(FE_FILES) dv/unit/fe/tb_fe_frontend.sv
fe_stray_open_ARGS    := +seed=31 +scenario=stray_open
fe_stray_open_DUT     := hrs_ingest hrs_condition hrs_chirp_timing hrs_chirp_records hrs_chirp_buffer
fe_stray_open_TIMEOUT := 600

# Table banks in use in each cycle around a chirp pulse
TESTS += fe_table_claim
fe_table_claim_TOP     := tb_fe_frontend
fe_table_claim_FILES   := $(FE_FILES) dv/unit/fe/tb_fe_frontend.sv
fe_table_claim_ARGS    := +seed=31 +scenario=table_claim
fe_table_claim_DUT     := hrs_ingest hrs_condition hrs_chirp_timing hrs_chirp_records hrs_chirp_buffer
fe_table_claim_TIMEOUT := 600
