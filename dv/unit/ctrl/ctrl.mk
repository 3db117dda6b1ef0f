# ----------------------------------------------------------------------------
# ctrl.mk : unit tests of the registers and the output DMA
# ----------------------------------------------------------------------------

CTRL_FILES := -f rtl/hrs.f -f rtl/hrs_checkers.f

TESTS += ctrl_regs
ctrl_regs_TOP   := tb_regs
ctrl_regs_FILES := $(CTRL_FILES) dv/unit/ctrl/tb_regs.sv
ctrl_regs_ARGS  := +seed=21
ctrl_regs_DUT   := hrs_regs

TESTS += ctrl_regs_small
ctrl_regs_small_TOP   := tb_regs_small
ctrl_regs_small_FILES := $(CTRL_FILES) dv/unit/ctrl/tb_regs.sv dv/unit/ctrl/tb_regs_small.sv
ctrl_regs_small_ARGS  := +seed=24
ctrl_regs_small_DUT   := hrs_regs

TESTS += ctrl_dma_large
ctrl_dma_large_TOP   := tb_dma_large
ctrl_dma_large_FILES := $(CTRL_FILES) dv/unit/ctrl/tb_dma.sv dv/unit/ctrl/tb_dma_large.sv
ctrl_dma_large_ARGS  := +seed=22
ctrl_dma_large_DUT   := hrs_dma

TESTS += ctrl_dma_small
ctrl_dma_small_TOP   := tb_dma_small
ctrl_dma_small_FILES := $(CTRL_FILES) dv/unit/ctrl/tb_dma.sv dv/unit/ctrl/tb_dma_small.sv
ctrl_dma_small_ARGS  := +seed=23
ctrl_dma_small_DUT   := hrs_dma
