# ============================================================================
# Makefile : lint, tests, elaboration, models, synthesis, layout
# ============================================================================

SHELL := /bin/bash

include tools/tools.mk
export SIM_CMD SIM_CHECK_CMD SIM_RANDOM_INIT

RTL_LIST   := rtl/hsd.f
TOP        := hsd_top
BUILD      := build
DPI_LIB    := $(BUILD)/dpi/libhsd_dpi.so
VLT_ROOT   := $(shell verilator --getenv VERILATOR_ROOT)
TEST_LISTS := 'dv/unit/*/tests.list' 'dv/phy/tests.list' 'dv/top/tests.list'
JOBS       ?= $(shell nproc)
ONLY       ?=

.PHONY: all ci lint test elab mutants coverage model clean training-time drift throughput goodput synth check-platform pnr formal

all: ci

ci: lint test elab mutants coverage

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f $(RTL_LIST)
	slang --top $(TOP) -f $(RTL_LIST)

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------
$(DPI_LIB): dv/common/hsd_dpi.c
	mkdir -p $(dir $@)
	gcc -O2 -shared -fPIC -I$(VLT_ROOT)/include/vltstd -o $@ $< -lz

test: $(DPI_LIB)
	python3 dv/run_tests.py --lists $(TEST_LISTS) --dpi $(DPI_LIB:.so=) --jobs $(JOBS) \
	  --out $(BUILD)/tests $(if $(ONLY),--only '$(ONLY)')

# ----------------------------------------------------------------------------
# Measured targets, each one test of the suite
# ----------------------------------------------------------------------------
training-time:
	$(MAKE) test ONLY='^train_basic$$'

drift:
	$(MAKE) test ONLY='^train_drift$$'

throughput:
	$(MAKE) test ONLY='^top_throughput$$'

goodput:
	$(MAKE) test ONLY='^top_goodput$$'

# ----------------------------------------------------------------------------
# Mutants of the units whose own tests pass
# ----------------------------------------------------------------------------
MUTANT_UNITS ?= hsd_sb hsd_ltsm hsd_dll_ctl hsd_align hsd_lane_map hsd_tx hsd_rx hsd_replay hsd_credit hsd_axi hsd_msg hsd_csr hsd_slot_queue

mutants: $(DPI_LIB)
	$(if $(strip $(MUTANT_UNITS)),python3 dv/mutants/run.py --units $(MUTANT_UNITS) --dpi $(DPI_LIB:.so=) --jobs $(JOBS),@echo "mutants: no unit enabled")

# ----------------------------------------------------------------------------
# Line and branch coverage in Verilator, and the top-level cover points
# ----------------------------------------------------------------------------
coverage: $(DPI_LIB)
	python3 dv/coverage/run.py --lists $(TEST_LISTS) --dpi $(DPI_LIB) --jobs $(JOBS) \
	  --out $(BUILD)/coverage $(if $(ONLY),--only '$(ONLY)')

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)
	$(ELAB_CMD) 2>&1 | tee $(BUILD)/elab.log; test $${PIPESTATUS[0]} -eq 0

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
                hsd_replay hsd_credit hsd_axi hsd_msg hsd_csr
RAM_MACROS   := fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 \
                fakeregfile_32x46
MACRO_LIBS   := $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
SYNTH_OUT    := $(BUILD)/syn

# The RAM wrappers map arrays over 4,096 bits to the PDK macros, whose
# libraries are read last because the first library sets the time unit.
SYNTH_ENV    := SYNTH_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" \
                SYNTH_RESET=i_rst_n SYNTH_DEFINES=HSD_RAM_MACROS SYNTH_THREADS=$(JOBS) \
                SYNTH_PATHS=20

check-platform:
	@for lib in $(SLOW_LIBS) $(MACRO_LIBS); do test -f $$lib || { echo "missing $$lib"; exit 1; }; done

synth: check-platform
	mkdir -p $(SYNTH_OUT)
	$(SYNTH_ENV) SYNTH_KEEP="$(UNITS)" SYNTH_GROUPS="$(UNITS:hsd_%=u_%)" \
	  $(SYNTH_CMD) $(TOP) $(RTL_LIST) syn/$(TOP).sdc $(SYNTH_OUT) 2>&1 | tee $(SYNTH_OUT)/synth.log; \
	  test $${PIPESTATUS[0]} -eq 0

# ----------------------------------------------------------------------------
# Place and route of each unit at the slow and fast corners (outside CI)
# ----------------------------------------------------------------------------
# The units that hold RAM wrappers wait for the macro mapping, and hsd_axi
# and hsd_msg are also past the size that is laid out whole.
PNR_UNITS ?= hsd_ltsm hsd_sb hsd_credit hsd_lane_map hsd_csr hsd_tx hsd_rx \
             hsd_align hsd_dll_ctl
PNR_OUT   := $(CURDIR)/$(BUILD)/pnr

pnr: check-platform
	status=0; for unit in $(PNR_UNITS); do \
	  out=$(PNR_OUT)/$$unit; rm -rf $$out; mkdir -p $$out; \
	  if ! $(SYNTH_ENV) SYNTH_FAIL_ON_SLACK=0 \
	      $(SYNTH_CMD) $$unit $(RTL_LIST) syn/$(TOP).sdc $$out/syn > $$out/synth.log 2>&1; then \
	    echo "$$unit: synthesis failed ($$out/synth.log)"; status=1; continue; \
	  fi; \
	  if ! $(MAKE) -C $$out -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	      DESIGN_NAME=$$unit WORK_HOME=$$out SYNTH_NETLIST_FILES=$$out/syn/$$unit.v \
	      NUM_CORES=$(JOBS) $(PNR_FLOW_ARGS) finish > $$out/flow.log 2>&1; then \
	    echo "$$unit: layout failed ($$out/flow.log)"; status=1; continue; \
	  fi; \
	  python3 syn/check_layout.py $$out/logs/asap7/$$unit/base || status=1; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Formal proofs at small sizes (outside CI)
# ----------------------------------------------------------------------------
# Each job is named as file or file:task of formal/*.sby and is stopped
# after five minutes, which counts as a failure. The unit tests then run
# again with the same properties bound in as concurrent assertions.
FORMAL_JOBS ?= hsd_slot_queue hsd_credit:class0 hsd_credit:class6 hsd_replay
FORMAL_OUT  := $(CURDIR)/$(BUILD)/formal

formal: $(DPI_LIB)
	mkdir -p $(FORMAL_OUT)
	status=0; for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$$(echo $$job | sed -n 's/.*://p'); name=$${job/:/_}; \
	  start=$$(date +%s); \
	  if (cd formal && timeout 300 sby -f -d $(FORMAL_OUT)/$$name $$file.sby $$task \
	      > $(FORMAL_OUT)/$$name.log 2>&1); then result=PASS; else result=FAIL; status=1; fi; \
	  echo "$$name: $$result in $$(( $$(date +%s) - start )) s ($(FORMAL_OUT)/$$name.log)"; \
	done; \
	python3 dv/run_tests.py --lists formal/tests.list --dpi $(DPI_LIB:.so=) --jobs $(JOBS) \
	  --out $(BUILD)/formal/tests || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Murphi models (outside CI)
# ----------------------------------------------------------------------------
MODELS := $(wildcard model/*.m)

model:
	mkdir -p $(BUILD)/model
	set -e; for m in $(MODELS); do \
	  name=$$(basename $$m .m); \
	  rumur $$m --output $(BUILD)/model/$$name.c; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$name | tee $(BUILD)/model/$$name.log; \
	done

clean:
	rm -rf $(BUILD)
