# ----------------------------------------------------------------------------
# Makefile : lint, tests and synthesis checks of both processors
# ----------------------------------------------------------------------------

SHELL        := bash
.SHELLFLAGS  := -o pipefail -c
.DEFAULT_GOAL := help

BUILD        ?= $(CURDIR)/build
JOBS         ?= $(shell nproc)
TEST_TIMEOUT ?= 900
DEFAULT_SEED ?= 1
UNITS        ?=

include tools/tools.mk

# ============================================================================
# Design
# ============================================================================

TOP          := hrs_top
DESIGN_F     := rtl/hrs.f
CHECKERS_F   := rtl/hrs_checkers.f
MACROS       := $(sort $(basename $(notdir $(wildcard rtl/macros/fake*.sv))))

BUILDS       := large small
large_PARAMS := N_CHANNELS=16 N_STREAMS=4 N_LANES=2 LOG2_NMAX=11
small_PARAMS := N_CHANNELS=4 N_STREAMS=1 N_LANES=1 LOG2_NMAX=10

FRAME_TOP          := hrs_frame_top
FRAME_F            := rtl/hrs_frame.f
FRAME_CHECKERS_F   := rtl/hrs_frame_checkers.f
frame_large_PARAMS := N_CHANNELS=16 N_LANES=2
frame_small_PARAMS := N_CHANNELS=4 N_LANES=1

# ============================================================================
# Test declarations
# ============================================================================

TESTS :=
include $(sort $(shell find dv -name '*.mk' 2>/dev/null))

KNOWN_FAILING := dv/known_failing.txt

test_sims = $(filter $(or $(ONLY_SIMS),$(SIM_NAMES)),$(or $($(1)_SIMS),$(SIM_NAMES)))

# Seeds. A test's own seed is the +seed=N of its arguments, and its pre-step
# names the same one as --seed N. SEED=N replaces both in every test, so one
# command reruns the whole set on another seed.
SEED      ?=
base_seed = $(patsubst +seed=%,%,$(filter +seed=%,$($(1)_ARGS)))
test_seed = $(or $(SEED),$(call base_seed,$(1)),$(DEFAULT_SEED))
test_args = $(if $(SEED),$(patsubst +seed=%,+seed=$(SEED),$($(1)_ARGS)),$($(1)_ARGS))
test_pre  = $(if $(and $(SEED),$(call base_seed,$(1))),$(subst --seed $(call base_seed,$(1)) ,--seed $(SEED) ,$($(1)_PRE) ),$($(1)_PRE))

RUNS    := $(foreach t,$(TESTS),$(addprefix $(t)/,$(call test_sims,$(t))))
RESULTS := $(addprefix $(BUILD)/tests/,$(addsuffix /result,$(RUNS)))

.PHONY: FORCE
FORCE:

# Pre-step, once for each test, before any of its runs
define pre_rule
$(BUILD)/tests/$(1)/pre.done: FORCE
	@rm -rf $(BUILD)/tests/$(1) && mkdir -p $(BUILD)/tests/$(1)
	@$(if $($(1)_PRE),( $(subst @TEST@,$(BUILD)/tests/$(1),$(call test_pre,$(1))) ) > $(BUILD)/tests/$(1)/pre.log 2>&1 && ,)touch $$@ \
	  || echo "pre-step of $(1) failed, see $(BUILD)/tests/$(1)/pre.log"
endef

# Verilator builds shared by every test that names one in name_SHARED. A
# shared build K takes its files and top from K_SHARED_FILES and
# K_SHARED_TOP, and its tests pass their case through plusargs only.
SHARED_BUILDS := $(sort $(foreach t,$(TESTS),$($(t)_SHARED)))

define shared_rule
$(BUILD)/shared/$(1)/built: FORCE
	@rm -rf $(BUILD)/shared/$(1) && mkdir -p $(BUILD)/shared/$(1)
	@echo "build $(1)/verilator"
	@( $(call sim_build_verilator,$($(1)_SHARED_FILES),$($(1)_SHARED_TOP),$(DEFAULT_SEED),,,$(BUILD)/shared/$(1)) \
	  && $(call sim_trim_verilator,$(BUILD)/shared/$(1)) ) \
	  > $(BUILD)/shared/$(1)/build.log 2>&1 && touch $$@ \
	  || echo "shared build $(1) failed, see $(BUILD)/shared/$(1)/build.log"
endef

shared_key = $(if $(filter verilator,$(2)),$($(1)_SHARED))
run_home   = $(if $(call shared_key,$(1),$(2)),$(BUILD)/shared/$(call shared_key,$(1),$(2)),$(BUILD)/tests/$(1)/$(2))

# One run of a test on one simulator
define run_rule
$(BUILD)/tests/$(1)/$(2)/result: $(BUILD)/tests/$(1)/pre.done $(if $(call shared_key,$(1),$(2)),$(BUILD)/shared/$(call shared_key,$(1),$(2))/built)
	@echo "run   $(1)/$(2)"
	@tools/run_test.sh $(BUILD)/tests/$(1)/$(2) $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT)) $$< \
	  '$(SIM_FAIL_PATTERN)' \
	  "$(if $(call shared_key,$(1),$(2)),test -f $(BUILD)/shared/$(call shared_key,$(1),$(2))/built,$(call sim_build_$(2),$($(1)_FILES),$($(1)_TOP),$(call test_seed,$(1)),$(call test_args,$(1)),$($(1)_DUT),$(BUILD)/tests/$(1)/$(2)))" \
	  "$(call sim_run_$(2),$($(1)_FILES),$($(1)_TOP),$(call test_seed,$(1)),$(call test_args,$(1)),$($(1)_DUT),$(call run_home,$(1),$(2)))" \
	  "$($(1)_POST)"
endef

$(foreach k,$(SHARED_BUILDS),$(eval $(call shared_rule,$(k))))
$(foreach t,$(TESTS),$(eval $(call pre_rule,$(t))))
$(foreach t,$(TESTS),$(foreach s,$(call test_sims,$(t)),$(eval $(call run_rule,$(t),$(s)))))

# ============================================================================
# Targets
# ============================================================================

.PHONY: help lint test test-runs elab mutants coverage formal synth pnr

help:
	@echo "targets: lint test elab mutants coverage coverage-report formal synth synth-range synth-small synth-frame synth-unit pnr pnr-range pnr-small pnr-frame pnr-frame-small"
	@echo "make synth-frame FRAME_BUILD=small synthesizes the frame processor's small build"
	@echo "release steps: gate-test gate-reset (GATE_BUILD=small, large, frame_small or frame_large), gate (all four builds)"
	@echo "make test TESTS=name runs one test; ONLY_SIMS=sim restricts the simulators"

# Lint of both builds with the checkers
lint:
	@$(foreach b,$(BUILDS),echo "lint  verilator $(b)" && \
	  $(call lint_verilator,-f $(DESIGN_F) -f $(CHECKERS_F),$(TOP),$($(b)_PARAMS)) && \
	  echo "lint  slang $(b)" && \
	  $(call lint_slang,-f $(DESIGN_F) -f $(CHECKERS_F),$(TOP),$($(b)_PARAMS)) && ) true
	@$(foreach b,$(BUILDS),echo "lint  verilator frame $(b)" && \
	  $(call lint_verilator,-f $(FRAME_F) -f $(FRAME_CHECKERS_F),$(FRAME_TOP),$(frame_$(b)_PARAMS)) && \
	  echo "lint  slang frame $(b)" && \
	  $(call lint_slang,-f $(FRAME_F) -f $(FRAME_CHECKERS_F),$(FRAME_TOP),$(frame_$(b)_PARAMS)) && ) true
	@echo "lint passed"

# Tests, in parallel, then one summary
test:
	@test -n "$(strip $(RUNS))" || { echo "no test is declared"; exit 1; }
	@$(MAKE) --no-print-directory -j$(JOBS) test-runs
	@passed=0; failed=0; known=0; \
	for run in $(RUNS); do \
	  name=$${run%/*}; \
	  result=$$(cat $(BUILD)/tests/$$run/result 2>/dev/null || echo "FAIL no result"); \
	  reason=$$(grep -E "^$$name([[:space:]]|$$)" $(KNOWN_FAILING) 2>/dev/null | head -1 | sed -E "s/^$$name[[:space:]]*//"); \
	  listed=$$(grep -cE "^$$name([[:space:]]|$$)" $(KNOWN_FAILING) 2>/dev/null || true); \
	  if [[ $$result == PASS ]]; then \
	    passed=$$((passed + 1)); \
	    if [[ $${listed:-0} != 0 ]]; then echo "PASS  $$run (listed as known failing)"; else echo "PASS  $$run"; fi; \
	  elif [[ $${listed:-0} != 0 ]]; then \
	    known=$$((known + 1)); echo "KNOWN $$run: $${result#FAIL } (known failing: $$reason)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL  $$run: $${result#FAIL }"; \
	  fi; \
	done; \
	echo "$$known known failing"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

test-runs: $(RESULTS)

# Synthesis lint of both builds, macros as black boxes
elab:
	@mkdir -p $(BUILD)/elab
	@$(foreach b,$(BUILDS),echo "elab  $(b)" && \
	  tools/elab.sh $(BUILD)/elab/$(b).log \
	    $(call elab_check,$(TOP),$($(b)_PARAMS),$(MACROS),$(DESIGN_F)) && ) true
	@$(foreach b,$(BUILDS),echo "elab  frame $(b)" && \
	  tools/elab.sh $(BUILD)/elab/frame_$(b).log \
	    $(call elab_check,$(FRAME_TOP),$(frame_$(b)_PARAMS),$(MACROS),$(FRAME_F)) && ) true
	@echo "elab passed"

# Mutants of the named units, from dv/mutants.tsv
# Units whose own tests pass; their rows of the mutant table run in CI
MUTANT_UNITS ?= fft chirp_timing chirp_records chirp_buffer dma fifo compensate deskew phase_rotate window bin_select \
                condition ingest regs est estimator ref_extract cordic_vec top ref_delay \
                frame_regs frame_job cube_fetch cube_write corner_turn cell_buffer cell_power \
                cell_band cell_read cell_pkg tdm_rotate frame_pkg sync
MUTANT_SIMS  ?= sim

mutants:
	python3 scripts/run_mutants.py --units $(or $(UNITS),$(MUTANT_UNITS)) --sims $(MUTANT_SIMS) \
	  --work $(BUILD)/mutants --jobs $(JOBS)

# Synthesis of both processors in both builds at the slow corner, each a
# whole top: the range processor's large build (synth-range) and small build
# (synth-small), then the frame processor's large and small builds
# (synth-frame). Each must meet the clock in the layout estimate and in the
# ideal-clock report, and any run that fails fails the target, after the
# others ran.
synth:
	@status=0; \
	for target in synth-range synth-small "synth-frame FRAME_BUILD=large" "synth-frame FRAME_BUILD=small"; do \
	  echo "== make $$target"; \
	  $(MAKE) --no-print-directory $$target || { status=1; echo "== make $$target FAILED"; }; \
	done; \
	exit $$status

# Synthesis of the range processor's large build
.PHONY: synth-range
synth-range:
	@$(call synth_cmd,$(TOP),$(large_PARAMS),syn/hrs_top.sdc,$(DESIGN_F),$(BUILD)/synth/$(TOP),ideal=met)

# Synthesis of the frame processor at the slow corner, in the build that
# FRAME_BUILD names. Its AXI4 outputs and irq must leave flip-flops, and any
# path from an input to one of them fails the run.
FRAME_BUILD      ?= large
FRAME_REGISTERED := m_axi_*,irq
FRAME_SYNTH_OUT   = $(BUILD)/synth/$(FRAME_TOP)$(if $(filter small,$(FRAME_BUILD)),_small)

.PHONY: synth-frame
synth-frame:
	@test -n "$(filter large small,$(FRAME_BUILD))" || { echo "synth-frame: FRAME_BUILD is large or small"; exit 1; }
	@$(call synth_cmd,$(FRAME_TOP),$(frame_$(FRAME_BUILD)_PARAMS),syn/hrs_frame_top.sdc,$(FRAME_F),$(FRAME_SYNTH_OUT),registered=$(FRAME_REGISTERED) ideal=met)

# Synthesis of the small build, the netlist of the gate-level runs
.PHONY: synth-small
synth-small:
	@$(call synth_cmd,$(TOP),$(small_PARAMS),syn/hrs_top.sdc,$(DESIGN_F),$(BUILD)/synth/$(TOP)_small,ideal=met)

# Synthesis of one unit, with its default parameters unless PARAMS names some
.PHONY: synth-unit
synth-unit:
	@test -n "$(UNIT)" || { echo "name the unit: make synth-unit UNIT=hrs_fft [PARAMS=\"W_IN=29\"]"; exit 1; }
	@$(call synth_cmd,$(UNIT),$(PARAMS),syn/hrs_unit.sdc,$(DESIGN_F),$(BUILD)/synth/$(UNIT)$(subst $(synth_space),,$(addprefix _,$(subst =,,$(PARAMS)))))

# Line, branch and cover-point coverage of every test on Verilator. The
# report is written even when a test fails, and the target then fails too.
# coverage-report reads the runs of an earlier "make test COVERAGE=1" in
# COVERAGE_BUILD, so that CI counts coverage on its own test runs.
COVERAGE_BUILD      ?= $(BUILD)/coverage
COVERAGE_TARGET     := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_RUNS        = $(foreach t,$(TESTS),$(if $(filter verilator,$(or $($(t)_SIMS),$(SIM_NAMES))),\
                         $(COVERAGE_BUILD)/tests/$(t)/verilator))

.PHONY: coverage-report
coverage:
	@status=0; \
	$(MAKE) --no-print-directory test ONLY_SIMS=verilator COVERAGE=1 BUILD=$(COVERAGE_BUILD) \
	  || status=1; \
	$(MAKE) --no-print-directory coverage-report COVERAGE_BUILD=$(COVERAGE_BUILD) || status=1; \
	exit $$status

coverage-report:
	@test -n "$(strip $(COVERAGE_RUNS))" || { echo "no test runs on Verilator"; exit 1; }
	@python3 scripts/coverage_report.py --runs $(COVERAGE_RUNS) --out $(COVERAGE_BUILD)/report \
	  --exclusions $(COVERAGE_EXCLUSIONS) --testplan doc/testplan.rst doc/frame_testplan.rst \
	  --target $(COVERAGE_TARGET) --merge-tool $(VERILATOR_COVERAGE) \
	  --known-failing $(KNOWN_FAILING)

# Formal proofs of every task in dv/formal, one line per property. An
# undecided or failed proof fails the target.
FORMAL_BUILD ?= $(BUILD)/formal

formal:
	@python3 dv/formal/run_formal.py --build $(FORMAL_BUILD) --jobs $(JOBS)

# ============================================================================
# Layout
# ============================================================================

# Each unit is synthesized anew, routed at both corners and proved equal to
# its RTL. Plain make pnr lays out every entry of the four groups below, then
# runs make gate, and any miss fails it. A group target lays out one group,
# with UNIT only that unit's entries, and with UNIT and PARAMS one run. An
# entry is a unit with its parameters after an @, parted by commas. A unit
# with a testbench dv/gate/tb_UNIT_reset.sv also runs its routed netlist
# through reset from unknown values in the simulator.
PNR_CONFIG   := pnr/config.mk
PNR_JOBS     ?= auto
PNR_DESIGN_F ?= $(DESIGN_F)
PNR_ROOT     ?= $(BUILD)/pnr
PNR_OUT       = $(PNR_ROOT)/$(UNIT)$(subst ::,_,$(subst $(synth_space),,$(addprefix _,$(subst =,,$(PARAMS)))))

# A UNIT or PARAMS of the environment would make a layout target a single run
ifneq ($(filter pnr pnr-%,$(MAKECMDGOALS)),)
ifneq ($(filter environment%,$(origin UNIT))$(filter environment%,$(origin PARAMS)),)
$(error UNIT or PARAMS is set in the environment: give them on the command line)
endif
endif

# The range processor's units at its large build's parameters
PNR_UNITS := hrs_skid hrs_fifo hrs_reset_sync hrs_ref_delay hrs_ingest hrs_ingest@HAS_REF=1 \
             hrs_bin_select hrs_chirp_timing hrs_window hrs_ref_extract hrs_chirp_buffer \
             hrs_deskew hrs_compensate@W_IN=22,STEP3=1 hrs_compensate@W_IN=18,NORMALIZE=1 \
             hrs_dma hrs_condition hrs_condition@HAS_REF=1 hrs_regs hrs_estimator hrs_mitigate \
             hrs_fft@W_IN=22,W_OUT=22 hrs_fft@W_IN=22,W_OUT=22,INVERSE=1 \
             hrs_fft@W_IN=29,W_OUT=32,FIXED=1

# The small build of the range processor: every unit whose instance in
# hrs_top takes other parameters in the small build, with the parameters of
# its instance at the small build's top parameters. The stream-0 ingest and
# conditioning, the reference extraction and the reference delay line take
# the same parameters in both builds and are laid out once, above.
PNR_SMALL_UNITS := hrs_chirp_buffer@N_CHANNELS=4,N_STREAMS=1,N_LANES=1,LOG2_NMAX=10 \
                   hrs_estimator@LOG2_NMAX=10 \
                   hrs_regs@N_CHANNELS=4,N_STREAMS=1,N_LANES=1,LOG2_NMAX=10 \
                   hrs_window@N_LANES=1,LOG2_NMAX=10 \
                   hrs_dma@N_CHANNELS=4,N_LANES=1,LOG2_NMAX=10 \
                   hrs_fft@N_LANES=1,LOG2_NMAX=10,W_IN=22,W_OUT=22 \
                   hrs_fft@N_LANES=1,LOG2_NMAX=10,W_IN=22,W_OUT=22,INVERSE=1 \
                   hrs_fft@N_LANES=1,LOG2_NMAX=10,W_IN=29,W_OUT=32,FIXED=1 \
                   hrs_mitigate@N_CHANNELS=4,N_LANES=1 \
                   hrs_bin_select@N_LANES=1,LOG2_NMAX=10 \
                   hrs_chirp_timing@N_STREAMS=1,N_CHANNELS=4,LOG2_NMAX=10 \
                   hrs_compensate@N_LANES=1,W_IN=22,STEP3=1 \
                   hrs_compensate@N_LANES=1,W_IN=18,NORMALIZE=1 \
                   hrs_deskew@N_LANES=1,LOG2_NMAX=10

# The frame processor's units, in its large build and from its own file
# list. The Doppler engine takes the sideband type of the frame package as a
# type parameter, whose package prefix is written as an underscore in the
# folder name.
PNR_FRAME_UNITS := hrs_reset_sync hrs_frame_regs@N_CHANNELS=16,N_LANES=2 hrs_frame_job@N_CHANNELS=16 \
                   hrs_cube_fetch@N_CHANNELS=16 hrs_cube_write \
                   hrs_corner_turn@N_CHANNELS=16,N_LANES=2 hrs_cell_buffer@N_CHANNELS=16,N_LANES=2 \
                   hrs_tdm_rotate@N_LANES=2,LATENCY=30 \
                   hrs_fft@N_LANES=2,LOG2_NMAX=9,LOG2_NMIN=4,W_IN=25,W_OUT=32,FIXED=1,SB_T=hrs_frame_pkg::hrs_dop_sb_t

# The frame processor's small build: every unit whose instance in
# hrs_frame_top takes other parameters there
PNR_FRAME_SMALL_UNITS := hrs_frame_regs@N_CHANNELS=4,N_LANES=1 hrs_frame_job@N_CHANNELS=4 \
                         hrs_cube_fetch@N_CHANNELS=4 \
                         hrs_corner_turn@N_CHANNELS=4,N_LANES=1 hrs_cell_buffer@N_CHANNELS=4,N_LANES=1 \
                         hrs_tdm_rotate@N_LANES=1,LATENCY=30 \
                         hrs_fft@N_LANES=1,LOG2_NMAX=9,LOG2_NMIN=4,W_IN=25,W_OUT=32,FIXED=1,SB_T=hrs_frame_pkg::hrs_dop_sb_t

# Folder, file list and units of each group
PNR_GROUPS            := range small frame frame_small
pnr_root_range         = $(BUILD)/pnr
pnr_root_small         = $(BUILD)/pnr-small
pnr_root_frame         = $(BUILD)/pnr-frame
pnr_root_frame_small   = $(BUILD)/pnr-frame-small
pnr_f_range            = $(DESIGN_F)
pnr_f_small            = $(DESIGN_F)
pnr_f_frame            = $(FRAME_F)
pnr_f_frame_small      = $(FRAME_F)
pnr_units_range        = $(PNR_UNITS)
pnr_units_small        = $(PNR_SMALL_UNITS)
pnr_units_frame        = $(PNR_FRAME_UNITS)
pnr_units_frame_small  = $(PNR_FRAME_SMALL_UNITS)

# The units that take longest start first, so that the last runs are short
PNR_FIRST := hrs_fft hrs_chirp_buffer hrs_cell_buffer hrs_corner_turn hrs_regs hrs_estimator \
             hrs_mitigate hrs_deskew hrs_compensate hrs_condition hrs_frame_regs hrs_dma

# $(1) the groups to lay out, $(2) the unit whose entries alone are laid out
# (every unit when empty)
pnr_groups = python3 scripts/pnr_units.py --jobs $(PNR_JOBS) --cores $(NUM_CORES) \
    --make "$(MAKE)" --first "$(PNR_FIRST)" $(if $(strip $(2)),--only $(strip $(2))) \
    $(foreach g,$(1),--group $(g) $(pnr_root_$(g)) $(pnr_f_$(g)) "$(strip $(pnr_units_$(g)))")

# Sub-modules kept whole in synthesis, each proved against
# its own RTL, the unit with them as boxes, and the routed netlist against
# the synthesized one
PNR_KEEP_hrs_chirp_buffer := hrs_chirp_buffer_write hrs_chirp_buffer_entries hrs_chirp_buffer_read

# The reset synchronizer's input is its only reset
PNR_RESET_hrs_reset_sync := rst_async_n

PNR_FILES   = $(if $(PNR_SOURCES_$(UNIT)),$(PNR_OUT)/files.f,$(PNR_DESIGN_F))
PNR_WORDS   = stages=$(PNR_OUT)/synth/stages \
              $(if $(PNR_KEEP_$(UNIT)),keep=$(subst $(synth_space),$(synth_comma),$(strip $(PNR_KEEP_$(UNIT))))) \
              $(if $(PNR_RESET_$(UNIT)),reset=$(PNR_RESET_$(UNIT)))

.PHONY: pnr-range pnr-small pnr-frame pnr-frame-small
pnr:
ifneq ($(strip $(UNIT)),)
	@mkdir -p $(PNR_OUT) && rm -f $(PNR_OUT)/summary.txt
	@$(if $(PNR_SOURCES_$(UNIT)),{ cat $(PNR_DESIGN_F) && printf '%s\n' $(PNR_SOURCES_$(UNIT)); } > $(PNR_FILES))
	@$(call synth_cmd,$(UNIT),$(PARAMS),syn/hrs_unit.sdc,$(PNR_FILES),$(PNR_OUT)/synth,$(PNR_WORDS))
	@$(call pnr_cmd,$(UNIT),$(PARAMS),$(PNR_OUT),$(PNR_FILES),$(PNR_CONFIG),$(wildcard dv/gate/tb_$(UNIT)_reset.sv),$(PNR_KEEP_$(UNIT)))
else
	$(if $(strip $(PARAMS)),$(error PARAMS needs a UNIT))
	@status=0; \
	$(call pnr_groups,$(PNR_GROUPS)) || status=1; \
	$(MAKE) --no-print-directory gate || status=1; \
	exit $$status
endif

# $(1) the group: with UNIT and PARAMS one run in the group's folder, with
# UNIT alone that unit's entries of the group, and else the whole group
pnr_group_run    = $(MAKE) --no-print-directory pnr PNR_ROOT=$(pnr_root_$(1)) PNR_DESIGN_F=$(pnr_f_$(1))
pnr_group_target = $(if $(strip $(PARAMS)),$(if $(strip $(UNIT)),$(call pnr_group_run,$(1)),$(error \
    PARAMS needs a UNIT)),$(call pnr_groups,$(1),$(UNIT)))

pnr-range:
	@$(call pnr_group_target,range)

pnr-small:
	@$(call pnr_group_target,small)

pnr-frame:
	@$(call pnr_group_target,frame)

pnr-frame-small:
	@$(call pnr_group_target,frame_small)

# ============================================================================
# Gate-level runs
# ============================================================================

# Release steps, outside CI. gate-test runs top-level cases on the netlist of
# synthesis and judges them against the model as make test does, and
# gate-reset starts the same netlist with every flip-flop unknown and checks
# its outputs through reset and its first register accesses. GATE_BUILD
# selects the netlist: small and large are hrs_top's, from make synth-small
# and make synth-range, and frame_small and frame_large are hrs_frame_top's, from
# make synth-frame FRAME_BUILD=small and make synth-frame. Neither target
# synthesizes: a missing netlist, or one older than a file of rtl/ or syn/,
# the synthesis script or this Makefile, fails them. make gate runs both on
# every build, the builds at once, each build's output in its gate folder.
GATE_BUILDS              := small large frame_small frame_large
GATE_BUILD               ?= small
GATE_TESTS_small         := top_basic_small top_input_wait top_small_sizes
GATE_TESTS_large         := top_basic_large top_reset top_mem_errors
GATE_TESTS_frame_small   := frame_top_m16_small frame_top_regs_small frame_top_reset_between_small \
                            frame_top_tdm12_small
GATE_TESTS_frame_large   := frame_top_m16 frame_top_regs frame_top_reset_between \
                            frame_top_read_error frame_top_write_error frame_top_tdm12
GATE_TESTS               ?= $(GATE_TESTS_$(GATE_BUILD))
GATE_NETLIST_small       := $(BUILD)/synth/$(TOP)_small/netlist.v
GATE_NETLIST_large       := $(BUILD)/synth/$(TOP)/netlist.v
GATE_NETLIST_frame_small := $(BUILD)/synth/$(FRAME_TOP)_small/netlist.v
GATE_NETLIST_frame_large := $(BUILD)/synth/$(FRAME_TOP)/netlist.v
GATE_NETLIST             ?= $(GATE_NETLIST_$(GATE_BUILD))
GATE_SYNTH_small         := synth-small
GATE_SYNTH_large         := synth-range
GATE_SYNTH_frame_small   := synth-frame FRAME_BUILD=small
GATE_SYNTH_frame_large   := synth-frame
GATE_SYNTH_TARGET         = $(GATE_SYNTH_$(GATE_BUILD))
GATE_DIR                  = $(BUILD)/gate/$(GATE_BUILD)
GATE_TIMEOUT             ?= 3600

GATE_FRAME  = $(filter frame_%,$(GATE_BUILD))
GATE_SMALL  = $(filter small frame_small,$(GATE_BUILD))
GATE_TOP    = $(if $(GATE_FRAME),$(FRAME_TOP),$(TOP))

# The macro models and packages of the design list, the renamed netlist and
# the shell that gives it the name and parameters of its top
gate_macro_files = $(shell sed -n -E \
    's@^(rtl/macros/(hrs_macro_pkg|hrs_macro_sp_model|hrs_macro_rf_model|fake[a-z0-9_]+)\.sv)$$@\1@p' $(1))
GATE_MACRO_FILES       := $(call gate_macro_files,$(DESIGN_F))
GATE_FRAME_MACRO_FILES := $(call gate_macro_files,$(FRAME_F))
GATE_FILES        = $(if $(GATE_SMALL),+define+HRS_SMALL) rtl/hrs_pkg.sv \
                    $(if $(GATE_FRAME),rtl/hrs_frame_pkg.sv $(GATE_FRAME_MACRO_FILES),$(GATE_MACRO_FILES)) \
                    $(GATE_CELL_MODELS) $(GATE_DIR)/netlist.v \
                    dv/gate/$(GATE_TOP)_shell.sv
GATE_TB_FILES     = $(if $(GATE_FRAME),$(filter-out -f $(FRAME_F) $(FRAME_CHECKERS_F),$(FRAME_TB_FILES)),\
                    $(filter-out -f $(DESIGN_F) $(CHECKERS_F),$(TOP_TB_FILES)))

# The power-on testbench and its register program
GATE_POWER_ON_TB    = tb_$(GATE_TOP)_power_on
GATE_POWER_ON_FILES = +incdir+dv/gate dv/gate/$(GATE_POWER_ON_TB).sv
GATE_POWER_ON_GEN   = dv/gate/gen_$(if $(GATE_FRAME),frame_)reset_program.py

gate_result = result=$$(cat $(1)/result 2>/dev/null || echo "FAIL no result"); \
    printf '%-6s %s, %s build, %s s\n' "$${result%% *}" $(2) $(GATE_BUILD) $$(($$(date +%s) - start)) \
      | tee -a $(GATE_DIR)/summary.txt; \
    [[ $$result == PASS ]] || { echo "       $${result\#FAIL }, log in $(1)"; status=1; };

.PHONY: gate gate-netlist gate-test gate-reset

gate-netlist:
	@test -n "$(filter $(GATE_BUILDS),$(GATE_BUILD))" || { echo "gate: GATE_BUILD is one of $(GATE_BUILDS)"; exit 1; }
	@test -s $(GATE_NETLIST) \
	  || { echo "gate: no netlist $(GATE_NETLIST), run make $(GATE_SYNTH_TARGET) first"; exit 1; }
	@newer=$$(find rtl syn $(TOOLS_DIR)/synth.tcl $(TOOLS_DIR)/synth.sh Makefile -type f -newer $(GATE_NETLIST) | head -1); \
	  test -z "$$newer" || { echo "gate: $$newer is newer than $(GATE_NETLIST), synthesize again"; exit 1; }
	@test $(words $(GATE_CELL_MODELS)) -gt 1 || { echo "gate: no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@for model in $(GATE_CELL_MODELS); do \
	  test -f $$model || { echo "gate: cell model $$model is missing"; exit 1; }; done
	@mkdir -p $(GATE_DIR)
	@sed -E '0,/^module $(GATE_TOP)\(/s//module $(GATE_TOP)_netlist(/' $(GATE_NETLIST) > $(GATE_DIR)/netlist.v
	@test $$(grep -c '^module ' $(GATE_DIR)/netlist.v) -eq 1 && grep -q '^module $(GATE_TOP)_netlist(' $(GATE_DIR)/netlist.v \
	  || { echo "gate: $(GATE_NETLIST) does not hold exactly one module $(GATE_TOP)"; exit 1; }
	@rm -f $(GATE_DIR)/summary.txt

gate-test: gate-netlist
	@test -n "$(strip $(GATE_TESTS))" || { echo "gate: no test named"; exit 1; }
	@status=0; \
	$(foreach t,$(GATE_TESTS), \
	  echo "gate  $(t), $(GATE_BUILD) netlist"; start=$$(date +%s); \
	  rm -rf $(GATE_DIR)/$(t) && mkdir -p $(GATE_DIR)/$(t); \
	  ( $(subst @TEST@,$(GATE_DIR)/$(t),$(call test_pre,$(t))) ) > $(GATE_DIR)/$(t)/pre.log 2>&1 \
	    && touch $(GATE_DIR)/$(t)/pre.done; \
	  tools/run_test.sh $(GATE_DIR)/$(t)/sim $(GATE_TIMEOUT) $(GATE_DIR)/$(t)/pre.done \
	    '$(SIM_FAIL_PATTERN)' \
	    "$(call gate_build_sim,$(GATE_FILES) $(GATE_TB_FILES),$($(t)_TOP))" \
	    "$(call gate_run_sim,$(GATE_FILES) $(GATE_TB_FILES),$($(t)_TOP),$(call test_seed,$(t)),$(call test_args,$(t)))" \
	    "$($(t)_POST)"; \
	  $(call gate_result,$(GATE_DIR)/$(t)/sim,$(t))) \
	exit $$status

gate-reset: gate-netlist
	@status=0; start=$$(date +%s); \
	echo "gate  power-on reset, $(GATE_BUILD) netlist"; \
	rm -rf $(GATE_DIR)/power_on && mkdir -p $(GATE_DIR)/power_on; \
	python3 $(GATE_POWER_ON_GEN) --build $(patsubst frame_%,%,$(GATE_BUILD)) --out $(GATE_DIR)/power_on/program.txt \
	  > $(GATE_DIR)/power_on/pre.log 2>&1 && touch $(GATE_DIR)/power_on/pre.done; \
	tools/run_test.sh $(GATE_DIR)/power_on/sim $(GATE_TIMEOUT) $(GATE_DIR)/power_on/pre.done \
	  '$(SIM_FAIL_PATTERN)' \
	  "$(call gate_build_sim,$(GATE_FILES) $(GATE_POWER_ON_FILES),$(GATE_POWER_ON_TB))" \
	  "$(call gate_run_sim,$(GATE_FILES) $(GATE_POWER_ON_FILES),$(GATE_POWER_ON_TB),1,+program=$(GATE_DIR)/power_on/program.txt)"; \
	$(call gate_result,$(GATE_DIR)/power_on/sim,power_on) \
	exit $$status

# Both steps on every build, the builds at once. A build that stops before
# its summary fails as well.
gate:
	@status=0; pids=; trap 'kill $$pids 2> /dev/null' INT TERM HUP; \
	for build in $(GATE_BUILDS); do \
	  mkdir -p $(BUILD)/gate/$$build; \
	  $(MAKE) --no-print-directory -k gate-reset gate-test GATE_BUILD=$$build \
	    > $(BUILD)/gate/$$build/make.log 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	echo "gate-level summary:"; \
	for build in $(GATE_BUILDS); do \
	  cat $(BUILD)/gate/$$build/summary.txt 2> /dev/null \
	    || { echo "FAIL   $$build build stopped, log in $(BUILD)/gate/$$build/make.log"; status=1; }; \
	done; \
	exit $$status
