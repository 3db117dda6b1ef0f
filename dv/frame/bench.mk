# ----------------------------------------------------------------------------
# bench.mk : frame processor testbench builds
# ----------------------------------------------------------------------------
#
# Cases of the frame processor are declared in dv/frame/frame.mk, which make
# reads after this file, and use these names:
#   FRAME_TB_FILES     the files of the testbench and the design, large build
#   frame_tb_large     shared Verilator build of the large testbench
#   frame_tb_small     shared Verilator build of the small testbench
#   frame_tb_case      declares one case, arguments below
# A case names its build with name_SHARED := frame_tb_large or frame_tb_small,
# its top hrs_frame_tb_top and its random-start module hrs_frame_top, and the
# small build adds +define+HRS_SMALL before FRAME_TB_FILES.

# ============================================================================
# Testbench files
# ============================================================================

FRAME_TB_FILES := -f rtl/hrs_frame.f -f rtl/hrs_frame_checkers.f \
    dv/tb/hrs_tb_pkg.sv \
    dv/frame/hrs_frame_tb_pkg.sv \
    dv/frame/hrs_frame_port_checker.sv \
    dv/frame/hrs_frame_axi_mem.sv \
    dv/frame/hrs_frame_host.sv \
    dv/frame/hrs_frame_tb_top.sv

FRAME_TB_TOP := hrs_frame_tb_top
FRAME_TB_DUT := hrs_frame_top

frame_tb_large_SHARED_TOP   := $(FRAME_TB_TOP)
frame_tb_large_SHARED_FILES := $(FRAME_TB_FILES)
frame_tb_small_SHARED_TOP   := $(FRAME_TB_TOP)
frame_tb_small_SHARED_FILES := +define+HRS_SMALL $(FRAME_TB_FILES)

# ============================================================================
# Case declaration
# ============================================================================

# $(1) test name, $(2) case name, $(3) build (large or small), $(4) wall-clock
# limit in s, $(5) seed, $(6) simulators (both when empty)
define frame_tb_case
TESTS += $(1)
$(1)_TOP     := $(FRAME_TB_TOP)
$(1)_FILES   := $(if $(filter small,$(3)),+define+HRS_SMALL) $(FRAME_TB_FILES)
$(1)_SHARED  := frame_tb_$(3)
$(1)_ARGS    := +seed=$(5) +case=@TEST@/case +run=@RUN@
$(1)_PRE     := python3 dv/model/gen_frame_case.py --case $(2) --seed $(5) --build $(3) --out @TEST@/case
$(1)_POST    := python3 dv/model/check_frame_case.py --case @TEST@/case --run @RUN@
$(1)_DUT     := $(FRAME_TB_DUT)
$(1)_TIMEOUT := $(4)
$(1)_SIMS    := $(6)
endef

# ============================================================================
# Memory model
# ============================================================================

# Random bursts on one read and two write ports against a byte reference
TESTS += frame_axi_mem
frame_axi_mem_TOP     := tb_frame_axi_mem
frame_axi_mem_FILES   := dv/tb/hrs_tb_pkg.sv dv/frame/hrs_frame_tb_pkg.sv \
    dv/frame/hrs_frame_axi_mem.sv dv/frame/tb_frame_axi_mem.sv
frame_axi_mem_ARGS    := +seed=1 +run=@RUN@
frame_axi_mem_TIMEOUT := 300
