# ----------------------------------------------------------------------------
# prim.mk : tests of the FIFO, skid buffer, reset and RAM wrappers
# ----------------------------------------------------------------------------

PRIM_FILES := -f rtl/hrs.f -f rtl/hrs_checkers.f

TESTS += prim_fifo
prim_fifo_TOP   := tb_prim_fifo
prim_fifo_FILES := $(PRIM_FILES) dv/unit/prim/tb_prim_fifo_case.sv dv/unit/prim/tb_prim_fifo.sv
prim_fifo_ARGS  := +seed=11
prim_fifo_DUT   := hrs_fifo

TESTS += prim_skid
prim_skid_TOP   := tb_prim_skid
prim_skid_FILES := $(PRIM_FILES) dv/unit/prim/tb_prim_skid.sv
prim_skid_ARGS  := +seed=12
prim_skid_DUT   := hrs_skid hrs_reset_sync

TESTS += prim_ram
prim_ram_TOP    := tb_prim_ram
prim_ram_FILES  := $(PRIM_FILES) dv/unit/prim/tb_prim_ram_sp_case.sv \
                   dv/unit/prim/tb_prim_ram_1r1w_case.sv dv/unit/prim/tb_prim_ram.sv
prim_ram_ARGS   := +seed=13
prim_ram_DUT    := hrs_ram_sp hrs_ram_1r1w
