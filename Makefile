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

.PHONY: all lint lint-verilator lint-slang test test-python test-header test-sim full gate-eval elab coverage mutants synth clean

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

# Full use cases 2 and 3, outside continuous integration
full: $(BUILD)/frames
	SIM_BUILD=$(BUILD)/full dv/run_tests.sh dv/tests_full.txt "$(TESTS)"

# Gate settings tuned on their own seeds (noise 21, gate_all 11), then the defaults on the
# evaluation seeds (noise 4, gate_all 22, uc3_mid 9), all at the specified LLR scale of 4
GATE_FRAMES := $(BUILD)/gate_frames
GEN_GATE    := $(PYTHON) dv/stim/gen_frames.py --scale 4

gate-eval:
	@mkdir -p $(GATE_FRAMES)
	$(GEN_GATE) --set noise --seed 21 --out $(GATE_FRAMES)/noise_tune.txt
	$(GEN_GATE) --set gate_all --count 33000 --out $(GATE_FRAMES)/gate_all_tune.txt
	$(GEN_GATE) --set noise --out $(GATE_FRAMES)/noise.txt
	$(GEN_GATE) --set gate_all --seed 22 --count 66000 --out $(GATE_FRAMES)/gate_all_eval.txt
	$(GEN_GATE) --set uc3_mid --out $(GATE_FRAMES)/uc3_mid.txt
	$(PYTHON) dv/stim/tune_gate.py --sweep --noise $(GATE_FRAMES)/noise_tune.txt --bler $(GATE_FRAMES)/gate_all_tune.txt
	$(PYTHON) dv/stim/tune_gate.py --noise $(GATE_FRAMES)/noise.txt --bler $(GATE_FRAMES)/gate_all_eval.txt $(GATE_FRAMES)/uc3_mid.txt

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

# ============================================================================
# Coverage in Verilator, the test list of test-sim
# ============================================================================

coverage: $(BUILD)/frames
	dv/coverage.sh dv/tests.txt "$(TESTS)"

# ============================================================================
# Formal proofs, every .sby in dv/formal
# ============================================================================

FORMAL_PROOFS := $(sort $(wildcard dv/formal/*.sby))

.PHONY: formal

formal:
	@mkdir -p $(BUILD)/formal
	@failed=""; \
	for proof in $(FORMAL_PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD)/formal/$$name $$proof >$(BUILD)/formal/$$name.log 2>&1; \
	  status=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q "DONE (PASS, rc=0)" $(BUILD)/formal/$$name.log; then \
	    echo "PASS  $$name ($${secs}s)"; \
	  else \
	    echo "FAIL  $$name ($${secs}s) see $(BUILD)/formal/$$name.log"; \
	    grep -E "failed assertion|unreached cover|DONE" $(BUILD)/formal/$$name.log | sed 's/^/      /'; \
	    failed="$$failed $$name"; \
	  fi; \
	done; \
	[ -n "$(FORMAL_PROOFS)" ] || { echo "no proof found"; exit 1; }; \
	[ -z "$$failed" ] || { echo "failed proofs:$$failed"; exit 1; }

# ============================================================================
# Mutants, each on a copy of the tree, against the test named in its row
# ============================================================================

mutants: $(BUILD)/frames
	dv/mutants/run.sh

# ============================================================================
# Synthesis of the default build with a timing summary
# ============================================================================

# The soft-bit RAM macros are cells of their Liberty; nothing else is kept as a black box
synth:
	MACROS=fakeram7_256x32 tools/synth.sh $(TOP) rtl/ksc_default.f $(BUILD)/synth

# ============================================================================
# Layout unit by unit, equivalence of each routed netlist, gate-level runs
# ============================================================================

# Units laid out one by one, each whole and at full size. The block is past 1,000,000 cells, so
# it is not laid out at once. The LLR array (about 313,000 cells a core) is left out as well,
# because its layout takes about 45 minutes on two threads.
PNR_UNITS ?= ksc_regs ksc_result_writer ksc_gate ksc_code_build ksc_rate_recovery \
             ksc_pbch_mib ksc_softbuf ksc_sched ksc_tree_ctrl ksc_crc_select ksc_path_mgr

.PHONY: pnr eqcheck gls

pnr:
	BUILD=$(BUILD) tools/pnr.sh $(PNR_UNITS)

eqcheck:
	BUILD=$(BUILD) tools/eqcheck.sh $(PNR_UNITS)

# One top-level test and the reset from X on the netlist of make synth
gls:
	BUILD=$(BUILD) MACRO_MODELS=rtl/lib/macros/fakeram7_256x32.sv tools/gls.sh $(BUILD)/synth/synth.v regs

clean:
	rm -rf $(BUILD)
