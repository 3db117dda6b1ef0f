# ----------------------------------------------------------------------------
# refmit.mk : reference extractor and mitigation unit tests
# ----------------------------------------------------------------------------

REFMIT_FILES := -f rtl/hrs.f -f rtl/hrs_checkers.f
REFMIT_CASES := python3 dv/unit/refmit/refmit_cases.py

# ============================================================================
# Reference extractor
# ============================================================================

REFMIT_REF_TESTS := ref_review ref_wrap_burst ref_slip ref_saturation ref_random

# $(1) case, $(2) seed, $(3) suffix of the test name
define refmit_ref_test
TESTS += refmit_$(1)$(3)
refmit_$(1)$(3)_TOP   := tb_ref_extract
refmit_$(1)$(3)_FILES := $(REFMIT_FILES) dv/unit/refmit/tb_ref_extract.sv
refmit_$(1)$(3)_ARGS  := +seed=$(2) +case=@TEST@
refmit_$(1)$(3)_PRE   := $(REFMIT_CASES) $(1) --seed $(2) --out @TEST@
refmit_$(1)$(3)_DUT   := hrs_ref_extract hrs_cordic_vec
endef

$(eval $(call refmit_ref_test,ref_review,21))
$(eval $(call refmit_ref_test,ref_wrap_burst,22))
$(eval $(call refmit_ref_test,ref_saturation,23))
$(eval $(call refmit_ref_test,ref_random,24))
$(eval $(call refmit_ref_test,ref_slip,25))

# Seed 2, on which every case failed, kept as found
$(eval $(call refmit_ref_test,ref_review,2,_seed2))
$(eval $(call refmit_ref_test,ref_wrap_burst,2,_seed2))
$(eval $(call refmit_ref_test,ref_saturation,2,_seed2))
$(eval $(call refmit_ref_test,ref_random,2,_seed2))

# ============================================================================
# Interference mitigation
# ============================================================================

define refmit_mit_test
TESTS += refmit_$(1)
refmit_$(1)_TOP     := tb_mitigate
refmit_$(1)_FILES   := $(REFMIT_FILES) dv/unit/refmit/tb_mitigate.sv
refmit_$(1)_ARGS    := +seed=$(2) +case=@TEST@
refmit_$(1)_PRE     := $(REFMIT_CASES) $(1) --seed $(2) --out @TEST@
refmit_$(1)_DUT     := hrs_mitigate hrs_mit_detect hrs_mit_repair hrs_ram_1r1w
refmit_$(1)_TIMEOUT := 1200
endef

$(eval $(call refmit_mit_test,mit_review,31))
$(eval $(call refmit_mit_test,mit_straddle,32))
$(eval $(call refmit_mit_test,mit_snr,33))
$(eval $(call refmit_mit_test,mit_stall,34))
$(eval $(call refmit_mit_test,mit_weak,35))
$(eval $(call refmit_mit_test,mit_anchor,36))
