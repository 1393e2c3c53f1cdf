# ============================================================================
# Makefile : lint, test, elaboration and model runs
# ============================================================================

SHELL := /bin/bash

include tools/tools.mk
export SIM_CMD

RTL_LIST   := rtl/hsd.f
TOP        := hsd_top
BUILD      := build
DPI_LIB    := $(BUILD)/dpi/libhsd_dpi.so
VLT_ROOT   := $(shell verilator --getenv VERILATOR_ROOT)
TEST_LISTS := 'dv/unit/*/tests.list' 'dv/phy/tests.list' 'dv/top/tests.list'
JOBS       ?= $(shell nproc)
ONLY       ?=

.PHONY: all ci lint test elab model clean

all: ci

ci: lint test elab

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
# Elaboration check
# ----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)
	$(ELAB_CMD) 2>&1 | tee $(BUILD)/elab.log; test $${PIPESTATUS[0]} -eq 0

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
