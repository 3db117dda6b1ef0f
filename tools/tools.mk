# ----------------------------------------------------------------------------
# tools.mk : tool commands for lint, simulation and synthesis checks
# ----------------------------------------------------------------------------

# ============================================================================
# Executables
# ============================================================================

POPPY         ?= poppy
GATESYN       ?= gatesyn
LAYPNR        ?= laypnr
EQCHECK       ?= eqcheck
VERILATOR     ?= verilator
SLANG         ?= slang
VERILATOR_COVERAGE ?= verilator_coverage

TOOLS_DIR     := $(CURDIR)/tools
VERILATOR_JOBS ?= 2

# Simulator names that test fragments use in name_SIMS
SIM_NAMES     := sim verilator

# ============================================================================
# Lint
# ============================================================================

# $(1) file arguments, $(2) top, $(3) parameters as NAME=VALUE
lint_verilator = $(VERILATOR) --lint-only -Wall --top-module $(2) \
    $(addprefix -G,$(3)) rtl/lint_waivers.vlt $(1)

lint_slang = $(SLANG) --quiet --top $(2) $(addprefix -G ,$(3)) $(1)

# ============================================================================
# Simulation
# ============================================================================

# Every simulator has a build and a run command, both started from the
# repository root. Arguments: $(1) file arguments, $(2) top, $(3) seed,
# $(4) plusargs, $(5) modules that start from random two-state values (the
# whole testbench when empty), $(6) run folder.

# Team simulator. The build step only elaborates, so that a design that does
# not compile is told apart from a failing run.
sim_build_sim = $(POPPY) sim --lint-only $(1) --top $(2)

sim_run_sim = $(POPPY) sim $(1) --top $(2) --seed $(3) \
    --two-state=random:$(3) \
    $(if $(strip $(5)),$(addprefix --two-state-module ,$(5)),--two-state-scope $(2)) \
    $(4)

# Verilator, built into the run folder
sim_build_verilator = $(VERILATOR) --binary --assert --timing \
    --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
    -j $(VERILATOR_JOBS) --top-module $(2) -Mdir $(6)/obj -o sim \
    $(if $(COVERAGE),$(verilator_coverage_flags)) \
    rtl/lint_waivers.vlt $(1)

# A shared build keeps only its model once linked: the run needs nothing
# else of the build folder, and every object file of every shared build
# does not fit the disk of a CI machine. $(1) build folder.
sim_trim_verilator = find $(1)/obj -type f ! -name sim -delete

sim_run_verilator = $(6)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(3) \
    $(if $(COVERAGE),+verilator+coverage+file+@RUN@/coverage.dat) $(4)

# With COVERAGE set, lines, branches and cover properties are counted, not
# toggles. A shared build is run from several run folders, so the file is
# named from @RUN@ at run time rather than from the build folder. The large
# testbench's instrumented model took over 45 minutes to compile at the
# default -Os in one unit, against about a minute at -O1 with its start-up
# code at -O0, and runs as fast.
verilator_coverage_flags = --coverage-line --coverage-user \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

# Markers of a failed run in a simulation log, as an extended regular expression
SIM_FAIL_PATTERN := ^(ERROR|FATAL):|%(Error|Fatal)|Assertion failed|TEST FAILED

# ============================================================================
# Synthesis lint
# ============================================================================

# $(1) top, $(2) parameters as NAME=VALUE, $(3) black-box modules,
# $(4) file list
elab_check = $(GATESYN) lint --top $(1) --rules chip --no-latches \
    $(addprefix -G,$(2)) $(addprefix --blackbox ,$(3)) -f $(4)

# ============================================================================
# Synthesis
# ============================================================================

# ASAP7 slow corner (SS, 0.63 V, 100 C). Only the regular-Vt cells are read:
# they are the platform's primary Vt, whose cell LEF layout reads, and the
# low-Vt sets would leak more for a clock that the RTL is pipelined to meet
# without them. The macros come last, since the first library sets the units.
SYNTH_PLATFORM  ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR   ?= $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
    AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
    OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
    SEQ_RVT_SS_nldm_220123.lib)
SYNTH_MACRO_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(MACROS)))

# The platform's own list: the weakest drive strengths, scan flip-flops and
# clock gates
SYNTH_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_THREADS   ?= $(JOBS)
SYNTH_EFFORT    ?= medium

# $(1) top, $(2) parameters as NAME=VALUE, $(3) constraints, $(4) file list,
# $(5) result folder, $(6) further NAME=VALUE words of synth.tcl
synth_cmd = $(TOOLS_DIR)/synth.sh $(5) $(GATESYN) $(TOOLS_DIR)/synth.tcl \
    top=$(1) sdc=$(3) files=$(4) out=$(5) \
    params=$(subst $(synth_space),$(synth_comma),$(strip $(2))) \
    "libs=$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
    "dont_use=$(SYNTH_DONT_USE)" threads=$(SYNTH_THREADS) effort=$(SYNTH_EFFORT) \
    $(6)

synth_empty :=
synth_space := $(synth_empty) $(synth_empty)
synth_comma := ,

# ============================================================================
# Layout and equivalence
# ============================================================================

# The OpenROAD flow in FLOW_HOME runs with laypnr as its engine, on the
# netlist of synthesis, and eqcheck then proves the routed netlist against
# the RTL. The flow and the checker get NUM_CORES cores.
NUM_CORES       ?= 2

# Wall-clock budget of eqcheck (s). The estimator took 467 s to give up and
# the mitigation was still searching after 350 s, so the budget is wide.
EQ_BUDGET_S     ?= 7200

# $(1) top, $(2) parameters as NAME=VALUE, $(3) result folder holding synth/,
# $(4) file list, $(5) layout settings, $(6) reset testbench of the routed
# netlist (none when empty), $(7) modules kept whole in synthesis,
# each proved on its own (none when empty)
pnr_cmd = LAYPNR=$(LAYPNR) GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) POPPY=$(POPPY) \
    $(TOOLS_DIR)/pnr.sh out=$(3) top=$(1) files=$(4) config=$(5) \
    params=$(subst $(synth_space),$(synth_comma),$(strip $(2))) \
    "libs=$(SYNTH_CELL_LIBS)" "macros=$(MACROS)" cores=$(NUM_CORES) reset=$(6) \
    budget=$(EQ_BUDGET_S) keep=$(subst $(synth_space),$(synth_comma),$(strip $(7)))

# ============================================================================
# Gate-level simulation
# ============================================================================

# The platform's functional cell models, regular Vt, and empty.v for the tap
# and filler cells. The timing checks and paths are off (-nospecify), and
# every flip-flop starts at x in the simulator's four states, so no
# --two-state option is given.
GATE_CELL_DIR    ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS  = $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) \
                    $(GATE_CELL_DIR)/empty.v

# Runs take one thread. On a loaded machine, runs on the default threads
# twice printed "starting anew (without kinds, behind an internal fault: a
# turn of policy did not end (visit))" and took about ten times as long,
# with the same result. $(1) file arguments, $(2) top, $(3) seed,
# $(4) plusargs
gate_build_sim = $(POPPY) sim --lint-only -nospecify $(1) --top $(2)
gate_run_sim   = $(POPPY) sim -nospecify --threads 1 $(1) --top $(2) --seed $(3) $(4)
