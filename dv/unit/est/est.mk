# ----------------------------------------------------------------------------
# est.mk : polynomial estimator unit tests
# ----------------------------------------------------------------------------

EST_FILES := -f rtl/hrs.f -f rtl/hrs_checkers.f dv/unit/est/tb_est.sv
EST_CASES := python3 dv/unit/est/est_cases.py

define est_test
TESTS += est_$(1)
est_$(1)_TOP     := tb_est
est_$(1)_FILES   := $(EST_FILES)
est_$(1)_ARGS    := +seed=$(2) +case=@TEST@
est_$(1)_PRE     := $(EST_CASES) $(1) --seed $(2) --out @TEST@
est_$(1)_DUT     := hrs_estimator hrs_est_tables hrs_est_project hrs_est_decide hrs_est_coef \
                    hrs_est_mult hrs_est_mult_wide hrs_ram_sp hrs_ram_1r1w hrs_fifo
est_$(1)_TIMEOUT := 1200
endef

$(eval $(call est_test,orders,41))
$(eval $(call est_test,causes,42))
$(eval $(call est_test,stale,43))
$(eval $(call est_test,tag,44))
$(eval $(call est_test,corrupt,45))
$(eval $(call est_test,dropped,46))
$(eval $(call est_test,back_to_back,47))
$(eval $(call est_test,fit_id_wrap,48))
$(eval $(call est_test,no_basis,49))
$(eval $(call est_test,fast_unfitted,50))
$(eval $(call est_test,table_reads,51))
$(eval $(call est_test,spacing,52))
$(eval $(call est_test,condemned,53))
$(eval $(call est_test,beat_clock,54))
$(eval $(call est_test,record_pop,55))
