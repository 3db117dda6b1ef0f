# ----------------------------------------------------------------------------
# frame_ctrl.mk : unit tests of the frame registers and job sequencer
# ----------------------------------------------------------------------------

# The queue and RAM checkers of the shared primitives are bound here too
FRAME_CTRL_FILES := -f rtl/hrs_frame.f -f rtl/hrs_frame_checkers.f \
                    rtl/checkers/hrs_fifo_checker.sv rtl/checkers/hrs_ram_checker.sv

TESTS += frame_regs
frame_regs_TOP   := tb_frame_regs
frame_regs_FILES := $(FRAME_CTRL_FILES) dv/unit/frame/ctrl/tb_frame_regs.sv
frame_regs_ARGS  := +seed=41
frame_regs_DUT   := hrs_frame_regs

TESTS += frame_regs_small
frame_regs_small_TOP   := tb_frame_regs_small
frame_regs_small_FILES := $(FRAME_CTRL_FILES) dv/unit/frame/ctrl/tb_frame_regs.sv \
                          dv/unit/frame/ctrl/tb_frame_regs_small.sv
frame_regs_small_ARGS  := +seed=42
frame_regs_small_DUT   := hrs_frame_regs

TESTS += frame_job
frame_job_TOP   := tb_frame_job
frame_job_FILES := $(FRAME_CTRL_FILES) dv/unit/frame/ctrl/tb_frame_job.sv
frame_job_ARGS  := +seed=43 +cases=$(BUILD)/tests/frame_job
frame_job_PRE   := python3 dv/unit/frame/ctrl/job_ref.py --seed 43 --channels 16 \
                   --out $(BUILD)/tests/frame_job
frame_job_DUT   := hrs_frame_job

TESTS += frame_job_small
frame_job_small_TOP   := tb_frame_job_small
frame_job_small_FILES := $(FRAME_CTRL_FILES) dv/unit/frame/ctrl/tb_frame_job.sv \
                         dv/unit/frame/ctrl/tb_frame_job_small.sv
frame_job_small_ARGS  := +seed=44 +cases=$(BUILD)/tests/frame_job_small
frame_job_small_PRE   := python3 dv/unit/frame/ctrl/job_ref.py --seed 44 --channels 4 \
                         --out $(BUILD)/tests/frame_job_small
frame_job_small_DUT   := hrs_frame_job

TESTS += frame_ctrl
frame_ctrl_TOP   := tb_frame_ctrl
frame_ctrl_FILES := $(FRAME_CTRL_FILES) dv/unit/frame/ctrl/tb_frame_ctrl.sv
frame_ctrl_ARGS  := +seed=45
frame_ctrl_DUT   := hrs_frame_regs hrs_frame_job
