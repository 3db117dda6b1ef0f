# ----------------------------------------------------------------------------
# frame_ctrl.mk : unit tests of the frame registers and job sequencer
# ----------------------------------------------------------------------------

FRAME_CTRL_FILES := -f rtl/hrs_frame.f -f rtl/hrs_frame_checkers.f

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
