# Runoff-TM build and test targets. Tool commands come from tools/tools.mk.

include tools/tools.mk
include dv/murphi/model.mk

BUILD ?= build
JOBS ?= $(shell nproc)
RTL_F := rtl/ro_tm.f
SIZES := full proof
size_define = $(if $(filter proof,$(1)),+define+RO_PROOF_SIZE)
size_slang = $(if $(filter proof,$(1)),-DRO_PROOF_SIZE)

.PHONY: all ci lint lint-verilator lint-slang test test-sim test-verilator elab mutants coverage synth long clean

all: ci

ci: lint test elab mutants coverage

lint: lint-verilator lint-slang

lint-verilator:
	@for size in $(SIZES); do \
	  echo "lint: Verilator -Wall, $$size size"; \
	  verilator --lint-only -Wall --top-module ro_tm rtl/lint/waivers.vlt -f $(RTL_F) \
	    $$( [ $$size = proof ] && echo +define+RO_PROOF_SIZE ) || exit 1; \
	done

lint-slang:
	@for size in $(SIZES); do \
	  echo "lint: slang, $$size size"; \
	  slang --top ro_tm -f $(RTL_F) -Werror --quiet \
	    $$( [ $$size = proof ] && echo -DRO_PROOF_SIZE ) || exit 1; \
	done

test: test-sim test-verilator

test-sim:
	python3 scripts/run_tests.py --run '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)' \
	  --define-prefix '$(SIM_DEFINE_PREFIX)' --jobs $(JOBS) --out $(BUILD)/tests \
	  dv/tests/cases/unit.txt dv/tests/cases/regression.txt

# the top-level testbench also builds and runs in Verilator, in the build that coverage reuses
test-verilator:
	python3 scripts/coverage.py --smoke --jobs $(JOBS) --work $(BUILD)/coverage

elab:
	$(ELAB_RUN) -f $(RTL_F)

# line and branch coverage of the RTL in Verilator over the unit and regression lists
coverage:
	python3 scripts/coverage.py --jobs $(JOBS) --work $(BUILD)/coverage --order-from $(BUILD)/tests/seconds.txt

# proofs at the proof size; .ci/run calls make -j4 formal
FORMAL_TASKS := credit lists accounting top replay replay_copy secded
# the inductive accounting proof does not close yet, so it runs only on request
FORMAL_EXTRA_TASKS := accounting_induction
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_TASKS))
FORMAL_EXTRA_TARGETS := $(addprefix formal-,$(FORMAL_EXTRA_TASKS))

.PHONY: formal $(FORMAL_TARGETS) $(FORMAL_EXTRA_TARGETS)

# every task has its own time-out in dv/formal/ro_tm.sby; make -j4 formal runs them side by side
formal: $(FORMAL_TARGETS)
	@echo "formal: $(words $(FORMAL_TASKS)) passed, 0 failed"

$(FORMAL_TARGETS) $(FORMAL_EXTRA_TARGETS): formal-%:
	@mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f -d $(abspath $(BUILD))/formal/$* ro_tm.sby $* \
	  >$(abspath $(BUILD))/formal/$*.log 2>&1 || { tail -20 $(BUILD)/formal/$*.log; exit 1; }
	@grep -h 'DONE' $(BUILD)/formal/$*.log | tail -1

# runs too long for CI: the utilization sweep, the 2,000-round fairness run and a full-width RC wrap
long:
	python3 scripts/run_tests.py --run '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)' \
	  --define-prefix '$(SIM_DEFINE_PREFIX)' --jobs $(JOBS) --out $(BUILD)/long --timeout 3600 \
	  dv/tests/cases/long.txt

# deliberate one-line faults from dv/mutants/mutants.tsv, each applied to a copy and run against its test
mutants:
	python3 scripts/run_mutants.py --run '$(SIM_RUN)' --define-prefix '$(SIM_DEFINE_PREFIX)' \
	  --jobs $(JOBS) --work $(BUILD)/mutants

# full-size synthesis at the slow corner, netlist and reports in $(BUILD)/synth
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) $(BUILD)/synth >$(BUILD)/synth/synth.log 2>&1 || { tail -20 $(BUILD)/synth/synth.log; exit 1; }
	@cat $(BUILD)/synth/results.txt $(BUILD)/synth/unit_summary.txt

clean:
	rm -rf $(BUILD)
