# ----------------------------------------------------------------------------
# axi.mk : unit tests of the frame processor's AXI read and write managers
# ----------------------------------------------------------------------------

AXI_DIR   := dv/unit/frame/axi
# The queue and RAM checkers of the shared primitives are bound here too
AXI_FILES := -f rtl/hrs_frame.f -f rtl/hrs_frame_checkers.f \
             rtl/checkers/hrs_fifo_checker.sv rtl/checkers/hrs_ram_checker.sv
AXI_REF   := python3 $(AXI_DIR)/axi_ref.py

# ============================================================================
# Cube fetch
# ============================================================================

# $(1) test, $(2) top, $(3) channels, $(4) seed, $(5) memory plusargs
define axi_fetch_test
TESTS += $(1)
$(1)_TOP     := $(2)
$(1)_FILES   := $(AXI_FILES) $(AXI_DIR)/tb_cube_fetch.sv $(AXI_DIR)/$(2).sv
$(1)_ARGS    := +seed=$(4) +dir=@TEST@ $(5)
$(1)_PRE     := $(AXI_REF) fetch --channels $(3) --seed $(4) --out @TEST@
$(1)_DUT     := hrs_cube_fetch
$(1)_TIMEOUT := 300
endef

# Random stalls on AR and R, latency 1 to 60 cycles
$(eval $(call axi_fetch_test,axi_fetch_large,tb_cube_fetch_large,16,61,+ar_stall=30 +r_stall=30))
$(eval $(call axi_fetch_test,axi_fetch_small,tb_cube_fetch_small,4,62,+ar_stall=30 +r_stall=30))

# No stalls, latency 40, within what 64 bursts cover: one burst a cycle on
# the 512-chirp tiles
$(eval $(call axi_fetch_test,axi_fetch_rate,tb_cube_fetch_large,16,63,\
  +ar_stall=0 +r_stall=0 +lat_min=40 +lat_max=40 +min_ar_rate=98))

# One read beat every two cycles at latency 100: the 512-chirp tiles keep
# that rate, and 64 bursts are outstanding at most
$(eval $(call axi_fetch_test,axi_fetch_outstanding,tb_cube_fetch_large,16,64,\
  +ar_stall=0 +r_stall=0 +r_every=2 +lat_min=100 +lat_max=100 +min_ar_rate=49 +want_outstanding=1))

# ============================================================================
# Cube writer
# ============================================================================

# $(1) test, $(2) top, $(3) channels, $(4) seed, $(5) memory plusargs
define axi_write_test
TESTS += $(1)
$(1)_TOP     := $(2)
$(1)_FILES   := $(AXI_FILES) $(AXI_DIR)/tb_cube_write.sv $(AXI_DIR)/$(2).sv
$(1)_ARGS    := +seed=$(4) +dir=@TEST@ $(5)
$(1)_PRE     := $(AXI_REF) write --channels $(3) --seed $(4) --out @TEST@
$(1)_DUT     := hrs_cube_write
$(1)_TIMEOUT := 300
endef

$(eval $(call axi_write_test,axi_write_large,tb_cube_write_large,16,71,+aw_stall=30 +w_stall=30 +b_stall=30))
$(eval $(call axi_write_test,axi_write_small,tb_cube_write_small,4,72,+aw_stall=30 +w_stall=30 +b_stall=30))
$(eval $(call axi_write_test,axi_write_fast,tb_cube_write_large,16,73,+aw_stall=0 +w_stall=0 +b_stall=0 +in_stall=0 +min_in_rate=90))
