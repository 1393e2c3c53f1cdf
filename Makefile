# ============================================================================
# Makefile : lint, tests, elaboration, models, synthesis, layout
# ============================================================================

SHELL := /bin/bash

include tools/tools.mk
export SIM_CMD SIM_CHECK_CMD SIM_RANDOM_INIT SIM_SLOTS SIM_ONE_CPU

RTL_LIST   := rtl/hsd.f
TOP        := hsd_top
BUILD      := build
DPI_LIB    := $(BUILD)/dpi/libhsd_dpi.so
VLT_ROOT   := $(shell verilator --getenv VERILATOR_ROOT)
TEST_LISTS := 'dv/unit/*/tests.list' 'dv/phy/tests.list' 'dv/top/tests.list'
JOBS       ?= $(shell nproc)
ONLY       ?=

.PHONY: all ci ci-estimate lint format test elab mutants coverage model clean training-time drift throughput goodput synth \
        exit-latency idle-residency idle-drift idle-hold idle-saturated \
        fec-throughput fec-round-trip fec-goodput fec-training \
        check-platform pnr equiv port-paths gate-basic gate-reset gate-fec formal equiv-mutants

all: ci

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------
# The targets run at once and share JOBS slots through make's job server,
# which the runners of tests, mutants and proofs join, so that short targets
# fill the cores beside the long tests. A job holds one slot for each process
# or thread that it runs, so simulator runs are held to one thread and a
# proof by induction takes two slots. Each target prints its output when it
# ends, and a failed target fails ci once the others have run. The processor
# time of each target (user and system, its child processes included) is
# kept in $(CI_OUT)/TARGET.cpu, from which dv/costs.py takes lint and elab.
CI_TARGETS := coverage test mutants formal lint elab
CI_OUT     := $(BUILD)/ci

.PHONY: $(addprefix ci-,$(CI_TARGETS))

ci: $(DPI_LIB)
	@mkdir -p $(CI_OUT) && rm -f $(CI_OUT)/*.status $(CI_OUT)/*.cpu
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target \
	  $(addprefix ci-,$(CI_TARGETS)); \
	status=0; total=0; for target in $(CI_TARGETS); do \
	  result=$$(cat $(CI_OUT)/$$target.status 2>/dev/null || echo "not run"); \
	  printf 'ci: %-10s %s\n' $$target "$$result"; \
	  case "$$result" in passed*) ;; *) status=1;; esac; \
	  total=$$(( total + $$(cat $(CI_OUT)/$$target.cpu 2>/dev/null || echo 0) )); \
	done; \
	echo "ci: $$total s of processor time in all"; exit $$status

# Bash's time reports the processor time of the make and of every process
# below it. The target's own error output is sent around it on descriptor 3.
$(addprefix ci-,$(CI_TARGETS)): ci-%:
	@start=$$(date +%s); TIMEFORMAT='%U %S'; \
	{ time { if $(MAKE) --no-print-directory $* 2>&3; then result=passed; else result=failed; fi; }; } \
	  3>&2 2> $(CI_OUT)/$*.time; \
	cpu=$$(awk '{ printf "%.0f", $$1 + $$2 }' $(CI_OUT)/$*.time); echo $$cpu > $(CI_OUT)/$*.cpu; \
	echo "$$result in $$(( $$(date +%s) - start )) s, $$cpu s of processor time" > $(CI_OUT)/$*.status; \
	test $$result = passed

# Processor time of each target of make ci and its wall time on quiet cores,
# estimated from dv/costs.tsv (outside CI)
ESTIMATE_CORES ?= 2 8

ci-estimate:
	python3 dv/costs.py --estimate $(ESTIMATE_CORES) --lists $(TEST_LISTS) \
	  $(if $(COVERAGE_TESTS),--subset $(COVERAGE_TESTS)) --proofs $(FORMAL_JOBS) \
	  --formal-lists formal/tests.list --mutant-units $(MUTANT_UNITS)

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f $(RTL_LIST)
	slang --threads 1 --top $(TOP) -f $(RTL_LIST)

# ----------------------------------------------------------------------------
# Formatting of every SystemVerilog file (outside CI)
# ----------------------------------------------------------------------------
FORMAT_FILES = $(shell git ls-files 'rtl/*.sv' 'dv/*.sv' 'dv/*.svh' 'formal/*.sv')

format:
	@status=0; for file in $(FORMAT_FILES); do \
	  verible-verilog-format --flagfile=verible-format.flags --verify $$file > /dev/null 2>&1 \
	    || { echo "$$file: not in the formatter's layout, or not parsed"; status=1; }; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------
$(DPI_LIB): dv/common/hsd_dpi.c
	mkdir -p $(dir $@)
	gcc -O2 -shared -fPIC -I$(VLT_ROOT)/include/vltstd -o $@ $< -lz

# The tests whose window is long only to measure a target run shorter in
# make test. Their make targets below run the full window.
TEST_SHORTER ?= dv/top/shorter.tsv

test: $(DPI_LIB)
	python3 dv/run_tests.py --lists $(TEST_LISTS) --dpi $(DPI_LIB:.so=) --jobs $(JOBS) \
	  --out $(BUILD)/tests $(if $(ONLY),--only '$(ONLY)') $(if $(TEST_SHORTER),--shorter $(TEST_SHORTER))

# ----------------------------------------------------------------------------
# Measured targets, each one test of the suite
# ----------------------------------------------------------------------------
FULL_WINDOW := TEST_SHORTER=

training-time:
	$(MAKE) test $(FULL_WINDOW) ONLY='^train_basic$$'

drift:
	$(MAKE) test $(FULL_WINDOW) ONLY='^top_drift$$'

throughput:
	$(MAKE) test $(FULL_WINDOW) ONLY='^top_throughput$$'

# The goodput runs that compare the replay modes are in a list of their own,
# which make test and make coverage do not read.
GOODPUT_LIST := dv/top/goodput.list

goodput:
	$(MAKE) test $(FULL_WINDOW) TEST_LISTS='dv/top/tests.list $(GOODPUT_LIST)' ONLY='^top_goodput(_sel|_gbn)?$$'

# The lane FEC targets have a list of their own as well
FEC_TARGETS_LIST := dv/top/fec_targets.list

fec-throughput:
	$(MAKE) test $(FULL_WINDOW) TEST_LISTS='$(FEC_TARGETS_LIST)' ONLY='^top_fec_throughput$$'

fec-round-trip:
	$(MAKE) test $(FULL_WINDOW) TEST_LISTS='$(FEC_TARGETS_LIST)' ONLY='^top_fec_round_trip$$'

# The run without FEC is expected to retrain and may lose the link, so its
# figures are printed beside the target and its result does not decide it.
fec-goodput:
	$(MAKE) test $(FULL_WINDOW) TEST_LISTS='$(FEC_TARGETS_LIST)' ONLY='^top_fec_goodput$$'; status=$$?; \
	$(MAKE) test $(FULL_WINDOW) TEST_LISTS='$(FEC_TARGETS_LIST)' ONLY='^top_fec_goodput_off$$' \
	  || echo "fec-goodput: the run without FEC is reported, not judged"; \
	exit $$status

fec-training:
	$(MAKE) test $(FULL_WINDOW) TEST_LISTS='$(FEC_TARGETS_LIST)' ONLY='^top_fec_training$$'

exit-latency:
	$(MAKE) test $(FULL_WINDOW) ONLY='^top_idle_exit_latency$$'

idle-residency:
	$(MAKE) test $(FULL_WINDOW) ONLY='^top_idle_residency$$'

idle-drift:
	$(MAKE) test $(FULL_WINDOW) ONLY='^top_idle_drift$$'

idle-hold:
	$(MAKE) test $(FULL_WINDOW) ONLY='^top_idle_hold_(one_end|both_ends)$$'

idle-saturated:
	$(MAKE) test $(FULL_WINDOW) ONLY='^top_idle_saturated$$'

# ----------------------------------------------------------------------------
# Mutants of the units whose own tests pass
# ----------------------------------------------------------------------------
MUTANT_UNITS ?= hsd_sb hsd_ltsm hsd_dll_ctl hsd_align hsd_lane_map hsd_tx hsd_rx hsd_replay hsd_credit hsd_axi hsd_msg hsd_csr hsd_slot_queue hsd_pm hsd_fec

mutants: $(DPI_LIB)
	$(if $(strip $(MUTANT_UNITS)),python3 dv/mutants/run.py --units $(MUTANT_UNITS) --dpi $(DPI_LIB:.so=) --jobs $(JOBS) \
	  --out $(BUILD)/mutants,@echo "mutants: no unit enabled")

# ----------------------------------------------------------------------------
# Line and branch coverage in Verilator, and the top-level cover points
# ----------------------------------------------------------------------------
# COVERAGE_TESTS names the tests that the run takes from the lists, and
# empty takes them all.
COVERAGE_TESTS ?= dv/coverage/tests.tsv

coverage: $(DPI_LIB)
	python3 dv/coverage/run.py --lists $(TEST_LISTS) --dpi $(DPI_LIB) --jobs $(JOBS) \
	  --out $(BUILD)/coverage $(if $(ONLY),--only '$(ONLY)') \
	  --shorter $(TEST_SHORTER) dv/coverage/shorter.tsv $(if $(COVERAGE_TESTS),--subset $(COVERAGE_TESTS))

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Both builds of the RAM wrappers are elaborated, and the warnings that
# ELAB_ERRORS names fail the check.
RAM_MODELS := $(wildcard dv/models/*.sv)

elab:
	mkdir -p $(BUILD)
	{ $(ELAB_CMD) && $(ELAB_MACRO_CMD); } 2>&1 | tee $(BUILD)/elab.log; test $${PIPESTATUS[0]} -eq 0
	@if grep -E '$(ELAB_ERRORS)' $(BUILD)/elab.log; then \
	  echo "elab: the warnings above fail the check"; exit 1; fi

# ----------------------------------------------------------------------------
# Synthesis and timing at the slow corner (ASAP7 platform of the flow)
# ----------------------------------------------------------------------------
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SLOW_LIBS    := $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_, \
                  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz)
DONT_USE     := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
UNITS        := hsd_sb hsd_ltsm hsd_dll_ctl hsd_align hsd_lane_map hsd_tx hsd_rx \
                hsd_replay hsd_credit hsd_pm hsd_axi hsd_msg hsd_csr
RAM_MACROS   := fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 \
                fakeregfile_32x46
MACRO_LIBS   := $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
SYNTH_OUT    := $(BUILD)/syn

# The RAM wrappers map arrays over 4,096 bits to the PDK macros, whose
# libraries are read last because the first library sets the time unit.
SYNTH_ENV    := SYNTH_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" \
                SYNTH_RESET=i_rst_n SYNTH_DEFINES="HSD_RAM_MACROS HSD_CLOCK_GATE_CELL" SYNTH_THREADS=$(JOBS) \
                SYNTH_PATHS=20

check-platform:
	@for lib in $(SLOW_LIBS) $(MACRO_LIBS); do test -f $$lib || { echo "missing $$lib"; exit 1; }; done

# The top run also reports the reset copies and fails on a combinational
# path from an input port to an output port that port_paths.txt does not list.
synth: check-platform
	mkdir -p $(SYNTH_OUT)
	$(SYNTH_ENV) SYNTH_KEEP="$(UNITS)" SYNTH_GROUPS="$(UNITS:hsd_%=u_%)" \
	  SYNTH_RESET_CELLS="u_rst_*" SYNTH_PORT_PATHS=syn/port_paths.txt \
	  $(SYNTH_CMD) $(TOP) $(RTL_LIST) syn/$(TOP).sdc $(SYNTH_OUT) 2>&1 | tee $(SYNTH_OUT)/synth.log; \
	  test $${PIPESTATUS[0]} -eq 0

# ----------------------------------------------------------------------------
# Place and route of each unit at the slow and fast corners (outside CI)
# ----------------------------------------------------------------------------
# A unit over PNR_MAX_CELLS is laid out as the parts listed for it. A part is
# a module, with the parameters that its parent passes written after a colon
# (module:NAME=VALUE,NAME=VALUE) where they differ from its defaults. Every
# RAM macro is kept through synthesis, even one whose data nothing reads,
# because the equivalence check pairs each macro of the RTL with one of the
# netlist.
PNR_UNITS     ?= hsd_lane_map hsd_replay hsd_ltsm hsd_sb hsd_tx hsd_rx hsd_align \
                 hsd_dll_ctl hsd_credit hsd_pm hsd_csr hsd_axi hsd_msg
PNR_MAX_CELLS := 40000
PNR_CORES     ?= 3
PNR_OUT       := $(CURDIR)/$(BUILD)/pnr

# Paths from an input port to an output port that each layout top may have,
# with their reasons. Synthesis for a layout fails on any other.
PORT_PATHS_LIST := syn/unit_port_paths.txt

# hsd_axi is laid out as its parts. Its manager takes 4-bit IDs and 12-bit
# addresses, the smallest that hsd_axi accepts, because at 16-bit addresses
# it comes to 40,203 cells. Its two request queues (hsd_axi_mwq) are laid
# out whole on their own. The egress takes queues of 16 slots in place of 32, and one
# full-size slot queue stands for the three of the egress and the two of
# hsd_msg.
PNR_PARTS_hsd_axi := hsd_axi_parse hsd_axi_sub_wr hsd_axi_sub_rd \
                     hsd_axi_mgr:AXI_ID_W=4,AXI_ADDR_W=12 hsd_axi_mwq \
                     hsd_axi_egress:QUEUE_DEPTH=16 hsd_slot_queue
PNR_PARTS_hsd_msg := hsd_msg_tx hsd_msg_stx hsd_msg_rx hsd_msg_srx hsd_msg_unpack \
                     hsd_slot_queue

# hsd_dll_ctl came to 40,043 cells with the eye-copy move and to 42,053 with
# the mismatch limit of the lane FEC. It is laid out as one lane, which
# stands for the 18, and the move sequencer.
PNR_PARTS_hsd_dll_ctl := hsd_dll_ctl_lane hsd_dll_ctl_move

# hsd_align came to 40,863 cells with low-power idle and the test enable. It
# is laid out whole with a deskew depth of 7 words in place of 8, which
# brings it to 38,698 cells.
PNR_PARTS_hsd_align := hsd_align:MAX_DELAY=7

# PNR_ONLY names the layout tops to run out of PNR_UNITS, for example
# PNR_ONLY='hsd_axi_sub_rd hsd_axi_mgr'. Empty runs them all.
PNR_ONLY          ?=
PNR_ALL_RUNS      := $(foreach unit,$(PNR_UNITS),$(or $(PNR_PARTS_$(unit)),$(unit)))
PNR_RUNS          := $(if $(strip $(PNR_ONLY)),$(foreach run,$(PNR_ALL_RUNS),$(if \
                       $(filter $(PNR_ONLY),$(firstword $(subst :, ,$(run)))),$(run))),$(PNR_ALL_RUNS))

pnr: check-platform
	mkdir -p $(PNR_OUT)
	status=0; done_runs=; for run in $(PNR_RUNS); do \
	  case " $$done_runs " in *" $$run "*) continue;; esac; done_runs="$$done_runs $$run"; \
	  top=$${run%%:*}; params=$$(echo "$$run" | sed -n 's/^[^:]*://p' | tr ',' ' '); \
	  out=$(PNR_OUT)/$$top; rm -rf $$out; mkdir -p $$out; start=$$(date +%s); \
	  if ! $(SYNTH_ENV) SYNTH_FAIL_ON_SLACK=0 SYNTH_THREADS=$(PNR_CORES) \
	      SYNTH_PARAMS="$$params" SYNTH_MAX_CELLS=$(PNR_MAX_CELLS) SYNTH_REFERENCE=1 \
	      SYNTH_KEEP_MACROS="$(RAM_MACROS)" SYNTH_PORT_PATHS=$(PORT_PATHS_LIST) \
	      $(SYNTH_CMD) $$top $(RTL_LIST) syn/$(TOP).sdc $$out/syn > $$out/synth.log 2>&1; then \
	    echo "$$top: synthesis failed ($$out/synth.log)"; status=1; continue; \
	  fi; \
	  if ! $(MAKE) -C $$out -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	      DESIGN_NAME=$$top WORK_HOME=$$out SYNTH_NETLIST_FILES=$$out/syn/$$top.v \
	      NUM_CORES=$(PNR_CORES) $(PNR_FLOW_ARGS) finish > $$out/flow.log 2>&1; then \
	    echo "$$top: layout failed ($$out/flow.log)"; status=1; continue; \
	  fi; \
	  python3 syn/check_layout.py $$out $$top --params "$$params" \
	    --minutes $$(( ($$(date +%s) - start + 59) / 60 )) | tee $$out/check.txt; \
	  test $${PIPESTATUS[0]} -eq 0 || status=1; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Equivalence of each routed netlist to its RTL (outside CI)
# ----------------------------------------------------------------------------
# The packer of hsd_axi_egress can pass an unset carry_end_r into its slot
# queue. The RTL value is unknown there, and the proof of that part lets it
# take any value, so its claim excludes that case.
EQUIV_X_AS_ANY := hsd_axi_egress

equiv: check-platform
	status=0; done_runs=; for run in $(PNR_RUNS); do \
	  case " $$done_runs " in *" $$run "*) continue;; esac; done_runs="$$done_runs $$run"; \
	  top=$${run%%:*}; out=$(PNR_OUT)/$$top; start=$$(date +%s); \
	  x_as_any=$$(case " $(EQUIV_X_AS_ANY) " in *" $$top "*) echo 1;; *) echo 0;; esac); \
	  if EQUIV_X_AS_ANY=$$x_as_any $(EQUIV_CMD) $$out $$top $$out/results/asap7/$$top/base/6_final.v $(SLOW_LIBS) $(MACRO_LIBS) \
	      > $$out/equiv.log 2>&1; then result=PASS; else result="FAIL (exit $$?)"; status=1; fi; \
	  echo "$$top: equivalence $$result in $$(( $$(date +%s) - start )) s ($$out/equiv.log)" \
	    | tee $$out/equiv.txt; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Paths from input ports to output ports of each layout top (outside CI)
# ----------------------------------------------------------------------------
# Each top of PNR_RUNS is synthesized as for its layout, without the layout,
# and every input bus that reaches an output bus through logic alone is
# written to TOP.port_paths.rpt. A path that PORT_PATHS_LIST does not list
# for that top fails the target.
PORT_PATHS_OUT := $(BUILD)/port_paths

port-paths: check-platform
	mkdir -p $(PORT_PATHS_OUT)
	status=0; done_runs=; for run in $(PNR_RUNS); do \
	  case " $$done_runs " in *" $$run "*) continue;; esac; done_runs="$$done_runs $$run"; \
	  top=$${run%%:*}; params=$$(echo "$$run" | sed -n 's/^[^:]*://p' | tr ',' ' '); \
	  out=$(PORT_PATHS_OUT)/$$top; rm -rf $$out; mkdir -p $$out; start=$$(date +%s); \
	  if $(SYNTH_ENV) SYNTH_FAIL_ON_SLACK=0 SYNTH_THREADS=$(PNR_CORES) SYNTH_PARAMS="$$params" \
	      SYNTH_KEEP_MACROS="$(RAM_MACROS)" SYNTH_PORT_PATHS=$(PORT_PATHS_LIST) \
	      $(SYNTH_CMD) $$top $(RTL_LIST) syn/$(TOP).sdc $$out > $$out/synth.log 2>&1; then \
	    result=PASS; else result=FAIL; status=1; fi; \
	  if test -f $$out/$$top.port_paths.rpt; then sed "s/^/$$top: /" $$out/$$top.port_paths.rpt; \
	  else echo "$$top: no port path report"; result=FAIL; status=1; fi; \
	  echo "$$top: $$result in $$(( $$(date +%s) - start )) s ($$out/synth.log)"; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Gate-level simulation of the synthesized netlist (outside CI)
# ----------------------------------------------------------------------------
# Both dies run the full-size netlist on the kit's cell models, with every
# register starting unknown.
GATE_OUT     := $(BUILD)/gate
GATE_CELLS    = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GATE_TIMEOUT ?= 14400

$(GATE_OUT)/hsd_top_netlist.sv: $(shell grep -v '^//' $(RTL_LIST)) syn/$(TOP).sdc tools/synth.tcl | check-platform
	mkdir -p $(GATE_OUT)/syn
	$(SYNTH_ENV) SYNTH_FAIL_ON_SLACK=0 SYNTH_KEEP="$(UNITS)" \
	  $(SYNTH_CMD) $(TOP) $(RTL_LIST) syn/$(TOP).sdc $(GATE_OUT)/syn > $(GATE_OUT)/synth.log 2>&1
	python3 dv/gate/prepare_netlist.py --rtl rtl/$(TOP).sv --netlist $(GATE_OUT)/syn/$(TOP).v \
	  --top $(TOP) --out $@
	test -n "$(GATE_CELLS)"
	printf '%s\n' $(SIM_NETLIST_ARGS) $(GATE_CELLS) > $(GATE_OUT)/cells.f

gate-basic: $(GATE_OUT)/hsd_top_netlist.sv $(DPI_LIB)
	python3 dv/run_tests.py --lists dv/gate/tests.list --dpi $(DPI_LIB:.so=) --jobs 1 \
	  --out $(GATE_OUT)/tests --timeout $(GATE_TIMEOUT) --only '^gate_top_basic$$'

gate-reset: $(GATE_OUT)/hsd_top_netlist.sv $(DPI_LIB)
	python3 dv/run_tests.py --lists dv/gate/tests.list --dpi $(DPI_LIB:.so=) --jobs 1 \
	  --out $(GATE_OUT)/tests --timeout $(GATE_TIMEOUT) --only '^gate_reset$$'

gate-fec: $(GATE_OUT)/hsd_top_netlist.sv $(DPI_LIB)
	python3 dv/run_tests.py --lists dv/gate/tests.list --dpi $(DPI_LIB:.so=) --jobs 1 \
	  --out $(GATE_OUT)/tests --timeout $(GATE_TIMEOUT) --only '^gate_top_fec$$'

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
# Each job is named as file or file:task of formal/*.sby. Jobs share $(JOBS)
# slots, a proof by induction taking two because its base case and step run
# at once. Each is stopped after five minutes, which counts as a failure, as
# does any undecided proof. The unit tests then run again with
# the same properties bound in as concurrent assertions.
FORMAL_JOBS ?= hsd_slot_queue $(addprefix hsd_credit:class,0 1 2 3 4 5 6) hsd_credit:wrap \
               hsd_replay hsd_replay_bonded hsd_rx hsd_pm:small hsd_pm:full hsd_pm:cover \
               $(addprefix hsd_fec:,single_full0 single_full1 single_half0 single_half1 \
                 bound_full bound_half cover)
FORMAL_OUT  := $(BUILD)/formal

formal: $(DPI_LIB)
	status=0; \
	python3 formal/run.py --parallel $(JOBS) --limit 300 --out $(FORMAL_OUT) $(FORMAL_JOBS) || status=1; \
	python3 dv/run_tests.py --lists formal/tests.list --dpi $(DPI_LIB:.so=) --jobs $(JOBS) \
	  --out $(FORMAL_OUT)/tests || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Equivalence of the waived mutants to the design (outside CI)
# ----------------------------------------------------------------------------
EQUIV_MUTANTS ?= M09 M20 M52

equiv-mutants:
	python3 formal/mutant_equiv.py --jobs $(JOBS) --out $(BUILD)/equiv $(EQUIV_MUTANTS)

# ----------------------------------------------------------------------------
# Murphi models (outside CI)
# ----------------------------------------------------------------------------
# Each line of model/runs.list names a run, its model and the constants that
# the run overrides. ONLY selects runs by a regular expression, the checker
# takes JOBS threads, and a run that passes five minutes fails.
MODEL_RUNS := model/runs.list

model:
	mkdir -p $(BUILD)/model
	command -v rumur > /dev/null || { echo "model: rumur is not installed"; exit 1; }
	set -e -o pipefail; runs=$$(grep -v -e '^#' -e '^ *$$' $(MODEL_RUNS) | grep -E -- '$(or $(ONLY),.)'); \
	while read -r -u 3 run source constants; do \
	  out=$(BUILD)/model/$$run; \
	  python3 model/configure.py model/$$source.m $$out.m $$constants; \
	  rumur --threads $(JOBS) $$out.m --output $$out.c; \
	  cc -O2 -mcx16 -o $$out $$out.c -lpthread; \
	  TIMEFORMAT="model: $$run took %R s wall, %U s user and %S s system"; \
	  time { timeout 300 $$out | tee $$out.log; }; \
	done 3<<< "$$runs"

clean:
	rm -rf $(BUILD)
