# ============================================================================
# tools.mk : Commands of the simulator, synthesis and open tools
# ============================================================================

# ---- Simulator ----
SIM       ?= poppy
SIM_FLAGS ?= --timescale 1ns/1ps

# list, top, seed, plusargs, modules started from random two-state values
sim_run = $(SIM) sim $(SIM_FLAGS) -f $(1) --top $(2) --seed $(3) \
    $(if $(strip $(5)),--two-state=random:$(3) $(foreach module,$(5),--two-state-module $(module))) \
    $(4)

# ---- Verilator simulation ----
# Every Verilator run starts from random register and memory values, drawn
# from the test's seed. --autoflush writes out every $display at once, so a
# run stopped by TEST_TIMEOUT keeps its log.
#
# The model is verilated and then compiled by Verilator's own make, which
# takes the optimization level of each file from VL_MAKE_VARS: -O1 for the
# model, -O2 for Verilator's library and -O0 for the constructors and
# coverage set-up (OPT_SLOW). Output files of 5,000 statements in 8 groups
# compile in a sixth less CPU time than files of the default size. The runs
# are 4 to 6 times faster than at -O0 (mask_field_maxima in 128 s of CPU
# time instead of 809 s).
#
# A file over VL_HUGE_MB stays at -O0 and is compiled without the
# precompiled header, because gcc refuses a header built at another level.
# Only a single huge statement makes such a file, because Verilator splits
# functions between statements. All top-level tests once sat in one case
# statement of about 380,000 C++ lines, which gcc had not finished after 36
# minutes at -O1. No file of the present builds comes near the limit, and
# the rule keeps a build from stalling should such a statement return.
#
# The three top-level builds of make test run at once, so each takes only 4
# jobs. A loaded host ran out of memory while the three compiled on 8 jobs
# each.
VERILATOR      ?= verilator
VL_BUILD_JOBS  ?= 4
VL_COVERAGE    ?= 0
VL_HUGE_MB     ?= 8
VL_BUILD_FLAGS ?= --cc --exe --main --timing --autoflush --assert --timescale 1ns/1ps \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    --output-split 5000 --output-split-cfuncs 5000 --output-groups 8
VL_COVER_FLAGS := --coverage-line --coverage-user
VL_MAKE_VARS    = OPT_SLOW=-O0 OPT_GLOBAL=-O2 \
    'VL_HUGE=$$(shell find $$< -size +$(VL_HUGE_MB)M)' \
    'OPT_FAST=$$(if $$(VL_HUGE),-O0,-O1)' \
    'VK_PCH_I_FAST=$$(if $$(VL_HUGE),,-include $$(VM_PREFIX)__pch.h.fast)'

# list, top, build folder
vl_build = { $(VERILATOR) $(VL_BUILD_FLAGS) $(if $(filter 1,$(VL_COVERAGE)),$(VL_COVER_FLAGS)) \
    -f $(1) --top-module $(2) --Mdir $(3) -o sim -j $(VL_BUILD_JOBS) && \
    MAKEFLAGS= make -C $(3) -f V$(2).mk -j $(VL_BUILD_JOBS) $(VL_MAKE_VARS); }

# build folder, seed, plusargs, run folder
vl_run = $(1)/sim +verilator+seed+$(2) +verilator+rand+reset+2 \
    $(if $(filter 1,$(VL_COVERAGE)),+verilator+coverage+file+$(4)/coverage.dat) $(3)

# ---- Log judgement ----
# A test log passes only with TEST PASSED and none of these.
SIM_FAIL_PATTERN := TEST FAILED|Error|ERROR|error:|FATAL|Fatal|Assertion failed|assertion failed

# ---- Lint ----
SLANG ?= slang

# list, top, waiver file
vl_lint    = $(VERILATOR) --lint-only -Wall --timescale 1ns/1ps $(3) -f $(1) --top-module $(2)
slang_lint = $(SLANG) --quiet --timescale 1ns/1ps --error-limit 0 -Werror -f $(1) --top $(2)

# ---- Synthesis tool ----
GATESYN     ?= gatesyn
MACRO_CELLS := fakeram7_256x256 fakeram7_64x256

# Elaboration refuses latches, loops, undriven and multiply driven nets.
# The macro models stay black boxes, as they will in synthesis.
ELAB_FLAGS := --rules chip --no-latches --check-all --portable \
    $(foreach cell,$(MACRO_CELLS),--blackbox $(cell))

# list, top, run record
elab_run = $(GATESYN) --run-record $(3) lint --top $(2) $(ELAB_FLAGS) -f $(1)

# ---- Synthesis ----
# Slow corner, RVT. The macro libraries come last because the first library
# sets the time unit (ps), and theirs is ns.
SYN_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS  = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
    AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
    OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
    SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS = $(foreach cell,$(MACRO_CELLS),$(SYN_LIB_DIR)/$(cell).lib)
SYN_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_THREADS   ?= 4
SYN_PATHS     ?= 20
SYN_RESET     := rst_n

# list (without macro models), top, constraints, output folder
synth_run = $(GATESYN) --run-record $(4)/run.json tools/synth.tcl \
    $(1) $(2) $(3) $(4) $(SYN_RESET) $(SYN_THREADS) $(SYN_PATHS) \
    '$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)' '$(SYN_DONT_USE)'

# A clock out of reach (FLOW-042) or an SDC line that could not run
# (SDC-002) fails the run, because either one leaves the timing unchecked.
SYN_FAIL_PATTERN := FLOW-042|SDC-002
SYN_SUMMARY      := FLOW-040
# Each failing endpoint is one line of failing.txt
SYN_ENDPOINT     := ^Endpoint

# ---- Unit synthesis ----
# The same libraries and settings as synth_run, with the unit's parameter
# overrides set from the command line.
SYN_UNIT_PATHS ?= 4
SYN_PATH_LINE  := ^Path from

# sources, include folder, top, NAME=VALUE overrides, constraints, output folder
synth_unit_run = $(GATESYN) --run-record $(6)/run.json -e \
    'read_liberty $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)' \
    'set_dont_use {$(SYN_DONT_USE)}' \
    'read_rtl -include $(2) $(foreach override,$(4),-parameter $(override)) $(strip $(1))' \
    'set_reset_inputs rst_n' \
    'set_design_rules -same_polarity' \
    'set_thread_count $(SYN_THREADS)' \
    'link_design $(3)' \
    'read_sdc $(5)' \
    'synthesize' \
    'write_netlist $(6)/$(3).v' \
    'report_cell_usage' \
    'report_results' \
    'report_estimate -path_count $(SYN_UNIT_PATHS)'

# ---- Murphi models ----
RUMUR         ?= rumur
MODEL_CC      ?= cc
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

# model, output folder
model_run = $(RUMUR) --threads $(MODEL_THREADS) --output $(2)/model.c $(1) && \
    $(MODEL_CC) -O2 -mcx16 -o $(2)/model $(2)/model.c -lpthread && \
    timeout $(MODEL_TIMEOUT) $(2)/model

# A model passes only with exit code 0 and the pass line. The sed script
# prints the number of states explored.
MODEL_PASS   := No error found
MODEL_STATES := 's/^[[:space:]]*\([0-9][0-9]*\) states, [0-9]* rules fired.*/\1/p'

# ---- Gate-level simulation ----
# The synthesized netlist runs in four states with the RVT cell models and
# no specify blocks, so every register starts unknown.
GLS_CELL_DIR     = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS  = $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)
GLS_THREADS     ?= 2
GLS_FLAGS       ?= --timescale 1ns/1ps -nospecify --threads $(GLS_THREADS)

# list, netlist, top, seed, plusargs
gls_run = $(SIM) sim $(GLS_FLAGS) $(foreach model,$(GLS_CELL_MODELS),-v $(model)) \
    $(2) -f $(1) --top $(3) --seed $(4) $(5)
# ---- Layout ----
# Unit synthesis for layout: the settings of synth_unit_run, with any
# parameter overrides, and the inner stages kept as hints for the
# equivalence proof of the routed netlist.
LAYPNR     ?= laypnr
LAYPNR_EXE  = $(shell command -v $(LAYPNR))

# sources, include folder, top, NAME=VALUE overrides, constraints, output folder
pnr_synth_run = $(GATESYN) --run-record $(6)/run.json -e \
    'read_liberty $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)' \
    'set_dont_use {$(SYN_DONT_USE)}' \
    'read_rtl -include $(2) $(foreach override,$(4),-parameter $(override)) $(strip $(1))' \
    'set_reset_inputs $(SYN_RESET)' \
    'set_design_rules -same_polarity' \
    'set_thread_count $(SYN_THREADS)' \
    'link_design $(3)' \
    'read_sdc $(5)' \
    'synthesize -stages $(6)/stages' \
    'write_netlist $(6)/$(3).v' \
    'report_cell_usage' \
    'report_results'

# The stock flow runs every OpenROAD step in the router instead. A hook
# after the floorplan has the router keep the virtual port clock of the
# unit SDC at the arrival of the unit's own clock tree, at each step and
# corner. The stock flow has no variable for this.
PNR_TOOL_HOOKS := tools/align_ports.tcl
PNR_TOOL_VARS   = OPENROAD_EXE=$(LAYPNR_EXE) POST_FLOORPLAN_TCL=$(abspath $(PNR_TOOL_HOOKS))

# ---- Equivalence of routed netlists ----
# The reference is the unit's RTL as word-level cells, with the macros as
# boxes compared at their pins. Only exit code 0 is a proof: 1 is a
# difference and 2 is no answer.
EQCHECK        ?= eqcheck
EQ_BUDGET_S    ?= 1800
EQ_CELL_LIBS    = $(SYN_CELL_LIBS)
EQ_EMPTY       :=
EQ_SPACE       := $(EQ_EMPTY) $(EQ_EMPTY)
EQ_COMMA       := ,

# sources, include folder, top, NAME=VALUE overrides, output file
eq_ref_run = $(GATESYN) ref --top $(3) $(foreach cell,$(MACRO_CELLS),--blackbox $(cell)) \
    -I $(2) $(foreach override,$(4),-G $(override)) --findings $(5).found -o $(5) $(1)

# top, libraries; the job file goes to standard output. The checker
# refuses inputs in its own folder, so they lie in in/ below it.
eq_job = printf '%s\n' \
    "input_paths:" \
    "  - ['in/ref.v', 'in/ref.v.boxes']" \
    "  - ['in/routed.v', 'in/ref.v.boxes']" \
    "verilog_design1_top: '$(1)'" \
    "verilog_design2_top: '$(1)'" \
    "liberty_files: [$(subst $(EQ_SPACE),$(EQ_COMMA)$(EQ_SPACE),$(strip $(foreach lib,$(2),'$(lib)')))]" \
    "mode: replace" \
    "golden_x: free" \
    "coarse_cells: true" \
    "clock: ['clk']" \
    "hints: ['in/stages']" \
    "budget_wall_s: $(EQ_BUDGET_S)"

# folder holding job.yaml and in/
eq_run = cd $(1) && $(EQCHECK) --config job.yaml
