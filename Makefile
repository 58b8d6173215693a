# ----------------------------------------------------------------------------
# Makefile : lint, test and elaboration of Kouvola-SCL
# ----------------------------------------------------------------------------

BUILD   ?= build
PYTHON  ?= python3
BUILDS  := default one_core no_pbch no_gate
TOP     := ksc_top

include tools/tools.mk

export SIM_BUILD
export PYTHON

.PHONY: all lint lint-verilator lint-slang test test-python test-header test-sim elab clean

all: lint test elab

# ============================================================================
# Lint, every shipped build
# ============================================================================

lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "verilator lint $$build"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/ksc_$$build.f --top-module $(TOP) || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "slang lint $$build"; \
	  slang --quiet -f rtl/ksc_$$build.f --top $(TOP) || exit 1; \
	done

# ============================================================================
# Tests
# ============================================================================

test: test-python test-header test-sim

test-python:
	$(PYTHON) dv/stim/test_tables.py
	$(PYTHON) dv/stim/test_polar.py
	$(PYTHON) rtl/pbch/gen_ksc_pbch_tables.py --check

test-header:
	@mkdir -p $(BUILD)/header
	$(PYTHON) dv/unit/regs/check_header.py

test-sim: $(BUILD)/frames
	dv/run_tests.sh dv/tests.txt "$(TESTS)"

$(BUILD)/frames:
	@mkdir -p $@
	dv/stim/make_frames.sh $@

# ============================================================================
# Elaboration, every shipped build
# ============================================================================

elab:
	@for build in $(BUILDS); do \
	  echo "elaborate $$build"; \
	  $(call elab_cmd,rtl/ksc_$$build.f,$(TOP)) || exit 1; \
	done

clean:
	rm -rf $(BUILD)
