# ----------------------------------------------------------------------------
# Makefile : lint, test and elaboration of Kouvola-SCL
# ----------------------------------------------------------------------------

BUILD   ?= build
PYTHON  ?= python3
JOBS    ?= $(shell nproc)
BUILDS  := default one_core no_pbch no_gate
TOP     := ksc_top

include tools/tools.mk

export SIM_BUILD
export PYTHON
export JOBS

.PHONY: all lint lint-verilator lint-slang test test-python test-header test-sim full gate-eval operating-points elab coverage mutants synth clean

all: lint test elab

# ============================================================================
# Lint, every shipped build, JOBS at a time
# ============================================================================

# Each run's output is printed in one piece when it ends
lint:
	@$(MAKE) --no-print-directory -Otarget -k -j$(JOBS) lint-verilator lint-slang

lint-verilator: $(BUILDS:%=lint-verilator-%)

lint-slang: $(BUILDS:%=lint-slang-%)

lint-verilator-%:
	@echo "verilator lint $*"
	@verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/ksc_$*.f --top-module $(TOP)

lint-slang-%:
	@echo "slang lint $*"
	@slang --quiet -f rtl/ksc_$*.f --top $(TOP)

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

# With SIM_ONCE=1 the simulator runs only the tests that the coverage run leaves out, and the
# coverage run checks the rest. make sets it when test and coverage are both goals.
SIM_ONCE ?= $(if $(and $(filter test test-sim,$(MAKECMDGOALS)),$(filter coverage,$(MAKECMDGOALS))),1)

test-sim: $(BUILD)/frames
	RUN_ONLY="$(if $(SIM_ONCE),$(COVERAGE_OMIT))" dv/run_tests.sh dv/tests.txt "$(TESTS)"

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

# 1% operating points, the gate tuning inputs and the block errors of the stimulus description
# and of the LLR scale figures of the interface specification, outside continuous integration.
# Every part writes its own file in POINTS, so make -j runs them side by side, and the last step
# merges them into summary.txt and fails on a missing or unparsed part.
POINTS       := $(BUILD)/points
POINT_CODES  := $(foreach a,12 24 40 57 70,al1_a$(a)) \
                $(foreach al,2 4 8 16,$(foreach a,12 24 40 57 70 99 140,al$(al)_a$(a)))
UC_SETS      := uc1 uc3_lo uc3_mid uc3_hi
SCALE_SETS   := $(foreach scale,3 4 6 8,$(foreach set,uc3_lo uc3_mid uc3_hi,$(set)_scale$(scale)))
POINT_PARTS  := $(POINT_CODES:%=$(POINTS)/%.point) \
                $(POINTS)/gate_all.float $(POINTS)/gate_all.fixed \
                $(UC_SETS:%=$(POINTS)/%.float) $(UC_SETS:%=$(POINTS)/%.ref) \
                $(SCALE_SETS:%=$(POINTS)/%.float) $(SCALE_SETS:%=$(POINTS)/%.fixed)

.SECONDARY: $(addprefix $(POINTS)/,$(addsuffix .txt,noise gate_all $(UC_SETS) $(SCALE_SETS)))

operating-points: $(POINT_PARTS)
	@$(PYTHON) dv/stim/collect_points.py $(POINTS) >$(POINTS)/summary.txt; \
	status=$$?; cat $(POINTS)/summary.txt; exit $$status

# One search per AL and payload, each from seed 1
$(POINTS)/%.point:
	@mkdir -p $(@D)
	$(PYTHON) dv/stim/snr_scan.py --al $(subst al,,$(word 1,$(subst _, ,$*))) \
	  --a $(subst a,,$(word 2,$(subst _, ,$*))) --find 0.01 --count 3000 >$@.tmp
	@mv $@.tmp $@

# Gate tuning inputs at the specified scale
$(POINTS)/noise.txt:
	$(GEN_GATE) --set noise --out $@ || { rm -f $@; exit 1; }

$(POINTS)/gate_all.txt:
	$(GEN_GATE) --set gate_all --count 19800 --out $@ || { rm -f $@; exit 1; }

# Other sets, at the scale after _scale in the name or else the default
$(POINTS)/%.txt:
	$(PYTHON) dv/stim/gen_frames.py --set $(word 1,$(subst _scale, ,$*)) \
	  $(addprefix --scale ,$(word 2,$(subst _scale, ,$*))) --out $@ || { rm -f $@; exit 1; }

$(POINTS)/%.float: $(POINTS)/%.txt
	$(PYTHON) dv/stim/snr_scan.py --frames $< >$@.tmp
	@mv $@.tmp $@

$(POINTS)/%.ref: $(POINTS)/%.txt
	$(PYTHON) dv/stim/ref_decode.py $< >$@.tmp
	@mv $@.tmp $@

# tune_gate.py exits 1 when the gate rejects more than its share of correct DCIs. That status
# is kept in the part and fails the merge, so that every other part still runs.
$(POINTS)/%.fixed: $(POINTS)/%.txt $(POINTS)/noise.txt
	@status=0; \
	echo "$(PYTHON) dv/stim/tune_gate.py --noise $(POINTS)/noise.txt --bler $<"; \
	$(PYTHON) dv/stim/tune_gate.py --noise $(POINTS)/noise.txt --bler $< >$@.tmp || status=$$?; \
	grep -q "^# the gate rejected" $@.tmp || exit 1; \
	echo "# tune_gate exit $$status" >>$@.tmp && mv $@.tmp $@

$(BUILD)/frames:
	@mkdir -p $@
	dv/stim/make_frames.sh $@

# ============================================================================
# Elaboration, every shipped build, JOBS at a time
# ============================================================================

elab:
	@$(MAKE) --no-print-directory -Otarget -k -j$(JOBS) $(BUILDS:%=elab-%)

elab-%:
	@echo "elaborate $*"
	@$(call elab_cmd,rtl/ksc_$*.f,$(TOP))

# ============================================================================
# Coverage in Verilator, the test list of test-sim, JOBS at a time
# ============================================================================

# Tests left out of the coverage run, with the reasons in dv/coverage.rst. They are the tests that
# the simulator runs when SIM_ONCE is set.

# Reduced top-level builds, the ring-size testbench and the core unit testbench, left out whole
# with every test of their file lists, so that a new test of these builds runs in the simulator
# without an entry here
COVERAGE_OMIT_LISTS  := dv/tb/tb_one_core.f dv/tb/tb_no_gate.f dv/tb/tb_no_pbch.f \
                        dv/unit/ring/ring_regs.f dv/unit/core/core_unit.f
COVERAGE_OMIT_BUILDS := $(shell awk 'index(" $(COVERAGE_OMIT_LISTS) ", " " $$2 " ") { print $$1 }' \
                          dv/tests.txt)

# Unit tests whose data added no point to that of the unit tests kept
COVERAGE_OMIT_UNITS  := regs_seed2 writer_seed2 writer_seed3 writer_uci_sizes writer_uci_cancel \
                        writer_uci_errors writer_uci_backpressure writer_uci_full \
                        writer_uci_address writer_uci_reset writer_uci_random1 writer_uci_one_core \
                        select_unit_s1 select_unit_s2 sched_basic_s1 sched_basic_s2 sched_split_s1 \
                        sched_split_s2 sched_latency_s1 sched_latency_s2 sched_probe_s1 \
                        sched_probe_s2 sched_dedup_s1 sched_dedup_s2 sched_dedup_stream_s1 \
                        sched_dedup_stream_s2 sched_cap_s1 sched_cap_s2 sched_cap_write_s1 \
                        sched_cap_free_s1 sched_deadline_ring_s1 sched_deadline_ring_s2 \
                        sched_deadline_rec_s2 sched_abort_s1 sched_abort_s2 sched_abort_disabled_s1 \
                        sched_abort_disabled_s2 sched_abort_disabled_quiet_s1 sched_slverr_s2 \
                        sched_codes_s2 sched_random_s1 sched_random_s2 sched_reset_s1 \
                        sched_reset_s2 pbch_mib_seed2 model_self core_tb_s1 core_tb_frames \
                        core_tb_uci_cycles core_tb_uci_random core_tb_uci_cancel core_tb_uci_n \
                        core_tb_uci_pc core_tb_uci_sizes core_tb_uci_modes core_tb_uci_awgn \
                        core_tb_uci_noise sched_pbch_s1 sched_pbch_s2 sched_pbch_checks_s1 \
                        sched_pbch_mixed_s1 sched_pbch_mixed_s2 sched_pbch_cancel_s1 \
                        sched_pbch_random_s1 sched_pbch_random_s2 sched_pbch_off_s1 \
                        sched_cancel_race_s1 sched_cancel_race_s2 sched_cancel_buffered_s1 \
                        sched_cancel_buffered_s2 sched_cancel_order_s2 sched_cancel_arrival_s1 \
                        sched_cancel_arrival_s2 sched_uci_checks_s1 sched_uci_segments_s1 \
                        sched_uci_segments_s2 sched_uci_reserve_s1 sched_uci_reserve_one_core_s1 \
                        sched_uci_cancel_s1 sched_uci_cancel_one_core_s2 sched_uci_mixed_s1 \
                        sched_uci_mixed_one_core_s3

# Top-level tests whose data added no point to that of the tests kept, and which run faster in the
# simulator. top_abort_sweep and top_rr_cancel take about 16 and 3 minutes in Verilator against
# 2.5 minutes and 45 s in the simulator, and what they add to the coverage was not measured.
COVERAGE_OMIT_TOP    := top_uci_pay_base top_uc3 top_uc3_l16 top_al16 top_random_s1 \
                        top_random_s2 top_random_s3 top_random_list_s4 top_uc1_l16 \
                        top_list_cancel top_uc1_uci top_uc1_gapless top_uc1 top_noise_et \
                        top_uci_corners top_uci_checks top_abort_sweep top_rr_cancel

# Tests that fail in their Verilator build and pass in the simulator, listed as known issues in
# the README: two core tests whose frame files find no model code in Verilator, and a register
# access after reset that sees a wait state there
COVERAGE_OMIT_PORT   := core_tb_l16_unit_frames core_tb_mix_unit_frames top_reset_regs

COVERAGE_OMIT_TESTS  := $(COVERAGE_OMIT_BUILDS) $(COVERAGE_OMIT_TOP) $(COVERAGE_OMIT_UNITS) \
                        $(COVERAGE_OMIT_PORT)
COVERAGE_OMIT        ?= $(subst $(eval) ,|,$(strip $(COVERAGE_OMIT_TESTS)))

coverage: $(BUILD)/frames
	COVERAGE_OMIT="$(COVERAGE_OMIT)" dv/coverage.sh dv/tests.txt "$(TESTS)"

# ============================================================================
# Formal proofs, every .sby in dv/formal, JOBS at a time
# ============================================================================

# Longest first by processor time, so that the last two proofs end close together
FORMAL_ORDER  := llr_array_prove sched_record_cover sched_prove sched_uci_cover sched_small \
                 sched_mid sched_cover sched_drop_cover llr_array_cover sched_groups sched_reset
FORMAL_FOUND  := $(sort $(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/*.sby)))
FORMAL_NAMES  := $(filter $(FORMAL_FOUND),$(FORMAL_ORDER)) \
                 $(filter-out $(FORMAL_ORDER),$(FORMAL_FOUND))
FORMAL_PROOFS := $(FORMAL_NAMES:%=dv/formal/%.sby)
FORMAL_DIR    := $(BUILD)/formal

.PHONY: formal formal-proofs

# A proof passes only when sby exits 0 and its status file and log both say PASS. A time-out,
# an undecided proof, an error or a missing log fails it.
formal:
	@[ -n "$(FORMAL_PROOFS)" ] || { echo "no proof found"; exit 1; }
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) formal-proofs; \
	failed=""; \
	for name in $(FORMAL_NAMES); do \
	  log=$(FORMAL_DIR)/$$name.log; \
	  read -r status secs 2>/dev/null <$(FORMAL_DIR)/$$name.rc || { status=missing; secs=0; }; \
	  if [ "$$status" = 0 ] && grep -q "^PASS" $(FORMAL_DIR)/$$name/status 2>/dev/null && \
	     grep -q "DONE (PASS, rc=0)" $$log; then \
	    echo "PASS  $$name ($${secs}s)"; \
	  else \
	    echo "FAIL  $$name ($${secs}s, exit $$status) see $$log"; \
	    grep -E "failed assertion|unreached cover|TIMEOUT|UNKNOWN|ERROR|DONE" $$log 2>/dev/null | tail -n 5 | sed 's/^/      /'; \
	    failed="$$failed $$name"; \
	  fi; \
	done; \
	echo "formal: $(words $(FORMAL_NAMES)) proofs, $$(( $$(date +%s) - start ))s wall time, $(JOBS) at a time"; \
	[ -z "$$failed" ] || { echo "failed proofs:$$failed"; exit 1; }

formal-proofs: $(FORMAL_NAMES:%=$(FORMAL_DIR)/%.rc)

$(FORMAL_DIR)/%.rc: dv/formal/%.sby
	@start=$$(date +%s); \
	sby -f -d $(FORMAL_DIR)/$* $< >$(FORMAL_DIR)/$*.log 2>&1; \
	echo "$$? $$(( $$(date +%s) - start ))" >$@

# ============================================================================
# Mutants, each on a copy of the tree, against the test named in its row
# ============================================================================

# Equivalence proofs are left to make mutants-equiv, and their rows are reported as not proved.
# Tests that pass in make test of the same tree are not run again on the unchanged copy.
MUTANT_PROOF_ROWS := $(sort $(basename $(notdir $(wildcard dv/mutants/equiv/M*.eqy dv/mutants/equiv/M*.ys))))

.PHONY: mutants-equiv

mutants: $(BUILD)/frames
	BASE_SIM=$(SIM_BUILD) dv/mutants/run.sh

mutants-equiv: $(BUILD)/frames
	PROVE=1 ONLY="^($(subst $(eval) ,|,$(MUTANT_PROOF_ROWS)))$$" dv/mutants/run.sh

# ============================================================================
# Synthesis of one build with a timing summary
# ============================================================================

# Build of make synth, one of BUILDS. Only the default build's netlist is read by make gls.
SYNTH_BUILD ?= default
SYNTH_DIR   := $(BUILD)/synth$(if $(filter-out default,$(SYNTH_BUILD)),_$(SYNTH_BUILD))

# The soft-bit RAM macros are cells of their Liberty; nothing else is kept as a black box
synth:
	MACROS=fakeram7_256x32 tools/synth.sh $(TOP) rtl/ksc_$(SYNTH_BUILD).f $(SYNTH_DIR)

# ============================================================================
# Layout unit by unit, equivalence of each routed netlist, gate-level runs
# ============================================================================

# Units laid out one by one from the one config and SDC of syn/, each whole and at full size.
# The block is past 1,000,000 cells, so it is not laid out at once. ksc_core holds the tree
# controller, LLR array, path manager, CRC stage and gate of one core with its glue, about
# 1.74 million cells after layout. Its detailed route needs about 23 GB, so it must run alone
# on a 24 GB machine.
PNR_UNITS ?= ksc_regs ksc_result_writer ksc_code_build ksc_rate_recovery ksc_pbch_mib \
             ksc_softbuf ksc_sched ksc_tree_ctrl ksc_crc_select ksc_core

.PHONY: pnr equiv gls

pnr:
	BUILD=$(BUILD) tools/pnr.sh $(PNR_UNITS)

equiv:
	BUILD=$(BUILD) tools/equiv.sh $(PNR_UNITS)

# One top-level test and the reset from X on the netlist of make synth
gls:
	BUILD=$(BUILD) MACRO_MODELS=rtl/lib/macros/fakeram7_256x32.sv tools/gls.sh $(BUILD)/synth/synth.v regs

clean:
	rm -rf $(BUILD)
