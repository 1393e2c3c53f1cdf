# ============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# ============================================================================

# Simulator: one test, compiled and run at once. The test runner fills in
# {files}, {top}, {seed}, {dpi} and {args}. Every run is held to one
# simulation thread and one build thread, because the runners give each job
# one slot of make's job server and the simulator otherwise starts several.
SIM_ONE_THREAD := --threads 1 --build-threads 1
SIM_CMD ?= poppy sim $(SIM_ONE_THREAD) --cache build/simcache -f {files} --top {top} --seed {seed} -sv_lib {dpi} {args}

# Slots of one run in the runners. Held to one simulation thread, Poppy still
# starts a helper thread whenever its processor set holds more than one
# processor. The results are the same, but on top_sb_remote the helper cost
# 50 s of processor time in place of 34 s for a run of 26 s in place of 34 s,
# so every run is bound to one processor of its own (SIM_ONE_CPU) and takes
# one slot. Poppy then runs a single thread.
SIM_SLOTS   ?= 1
SIM_ONE_CPU ?= 1

# Simulator from random register state: {module} is the design top
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module {module}

# Elaboration check: no latch, loop, undriven or multiply driven net, with
# the RAM wrappers on flops and on the macros (their models stand in for the
# macros and are not judged). The clock gate wrapper is a black box, because
# its simulation model is the one intended latch.
ELAB_CMD ?= gatesyn lint --top hsd_top --rules chip --no-latches --blackbox hsd_clk_gate -f rtl/hsd.f
ELAB_MACRO_CMD ?= gatesyn lint --top hsd_top --rules chip --no-latches --blackbox hsd_clk_gate \
                  -D HSD_RAM_MACROS \
                  $(addprefix --ours ,$(RAM_MODELS)) -f rtl/hsd.f

# Warnings of the elaboration log that fail the check: an array read whose
# index can pass the end
ELAB_ERRORS ?= \[SV-276\]

# Simulator options for a netlist on the kit's cell models, which carry
# specify blocks with zero delays
SIM_NETLIST_ARGS ?= -nospecify

# Build check of one test without running it (mutant runs)
SIM_CHECK_CMD ?= poppy sim $(SIM_ONE_THREAD) --lint-only -f {files} --top {top}

# Synthesis and timing of one top: TOP FILE_LIST SDC OUT_DIR, with the
# libraries and options passed in the environment
SYNTH_CMD ?= gatesyn tools/synth.tcl

# Place and route: the stock OpenROAD flow, run by laypnr. The virtual clock
# of the port delays follows the clock tree at every step.
PNR_FLOW_ARGS ?= OPENROAD_EXE=$(shell command -v laypnr) \
                 POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_floorplan.tcl

# Equivalence of a routed netlist to the RTL: WORK_DIR TOP NETLIST LIBERTY...
EQUIV_CMD ?= tools/equiv.sh
