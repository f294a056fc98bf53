# Runoff-TM build and test targets. Tool commands come from tools/tools.mk and tools/signoff.mk.

include tools/tools.mk
include tools/signoff.mk
include dv/murphi/model.mk

BUILD ?= build
JOBS ?= $(shell nproc)
RTL_F := rtl/ro_tm.f
SIZES := full proof
size_define = $(if $(filter proof,$(1)),+define+RO_PROOF_SIZE)
size_slang = $(if $(filter proof,$(1)),-DRO_PROOF_SIZE)

.PHONY: all ci lint lint-verilator lint-slang test test-sim test-verilator elab mutants mutant-proofs coverage synth long \
  clean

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
FORMAL_TASKS := credit lists queues accounting top replay replay_copy secded
# the inductive accounting proofs do not close yet, so they run only on request
FORMAL_EXTRA_TASKS := accounting_induction buffer buffer_pdr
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

# equivalence proofs of the rows marked equivalent, outside CI
mutant-proofs:
	python3 scripts/prove_mutants.py --jobs $(JOBS) --work $(BUILD)/mutant-proofs

# full-size synthesis at the slow corner, netlist and reports in $(BUILD)/synth
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) $(BUILD)/synth >$(BUILD)/synth/synth.log 2>&1 || { tail -20 $(BUILD)/synth/synth.log; exit 1; }
	@cat $(BUILD)/synth/results.txt $(BUILD)/synth/unit_summary.txt

clean:
	rm -rf $(BUILD)

# layout at the slow and fast corners (outside CI), in $(BUILD)/pnr/$(PNR_SIZE)
# The whole design is laid out at the proof size by default. PNR_UNIT lays out one unit that
# holds macros at full size, in $(BUILD)/pnr/$(PNR_UNIT).
PNR_UNITS := ro_fbuf ro_flowtab ro_egress
PNR_SIZE ?= $(if $(PNR_UNIT),full,proof)
ifeq ($(filter $(PNR_SIZE),$(SIZES)),)
  $(error PNR_SIZE must be one of: $(SIZES))
endif
ifneq ($(PNR_UNIT),)
  ifeq ($(filter $(PNR_UNIT),$(PNR_UNITS)),)
    $(error PNR_UNIT must be one of: $(PNR_UNITS))
  endif
  ifneq ($(PNR_SIZE),full)
    $(error PNR_UNIT lays out a unit at full size only)
  endif
endif
PNR_TOP = $(or $(PNR_UNIT),ro_tm)
PNR_DEFINES = $(if $(filter proof,$(PNR_SIZE)),RO_PROOF_SIZE)
PNR_DIR = $(abspath $(BUILD))/pnr/$(or $(PNR_UNIT),$(PNR_SIZE))
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_TOP)/base
PNR_NETLIST = $(PNR_DIR)/synth/$(PNR_TOP).v
EQ_NAME = $(or $(PNR_UNIT),$(PNR_SIZE))

.PHONY: pnr pnr-synth pnr-flow

pnr:
	$(MAKE) pnr-synth
	$(MAKE) pnr-flow
	python3 syn/check_layout.py --variant asap7/$(PNR_TOP)/base $(PNR_DIR)

pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name OpenROAD-flow-scripts' flow folder"; exit 1; }
	@rm -rf $(PNR_DIR)/synth && mkdir -p $(PNR_DIR)/synth
	$(call PNR_SYNTH_RUN,$(PNR_DIR)/synth/stages,$(PNR_DEFINES),$(PNR_TOP)) $(PNR_DIR)/synth >$(PNR_DIR)/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/synth/synth.log; exit 1; }
	@cat $(PNR_DIR)/synth/results.txt

# the flow's own synthesis only copies the netlist, and -o keeps make from redoing it
pnr-flow:
	@test -n "$(PNR_EXE)" || { echo "pnr-flow: the router is not installed"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "pnr-flow: no netlist, make pnr-synth comes first"; exit 1; }
	@rm -rf $(PNR_DIR)/results $(PNR_DIR)/logs $(PNR_DIR)/reports $(PNR_DIR)/objects
	@mkdir -p $(PNR_RESULTS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp syn/ro_tm.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_DIR) && $(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(PNR_TOP) \
	  SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish >$(PNR_DIR)/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/flow.log; exit 1; }

# the routed netlist against the RTL, and the synthesized one for a size without a routed netlist
.PHONY: equivalence equivalence-synth gatesim

equivalence:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "equivalence: no routed netlist, make pnr comes first"; exit 1; }
	$(call EQ_RUN,$(PNR_DEFINES),$(PNR_TOP)) $(PNR_RESULTS)/6_final.v $(PNR_DIR)/synth/stages \
	  $(BUILD)/equivalence/$(EQ_NAME)

equivalence-synth:
	@test -f $(PNR_NETLIST) || { echo "equivalence-synth: no netlist, make pnr-synth comes first"; exit 1; }
	$(call EQ_RUN,$(PNR_DEFINES),$(PNR_TOP)) $(PNR_NETLIST) $(PNR_DIR)/synth/stages \
	  $(BUILD)/equivalence-synth/$(EQ_NAME)

# the latency test on the layout's synthesized netlist, at its size, started from unknown values
GATE_DIR = $(abspath $(BUILD))/gatesim/$(PNR_SIZE)

gatesim:
	@test -z "$(PNR_UNIT)" || { echo "gatesim: runs on the whole design, not on PNR_UNIT"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "gatesim: no netlist, make pnr-synth comes first"; exit 1; }
	@mkdir -p $(GATE_DIR)
	sed 's/^module ro_tm(/module ro_tm_netlist(/' $(PNR_NETLIST) >$(GATE_DIR)/ro_tm_netlist.v
	$(call GATE_SIM_RUN,$(GATE_DIR)/ro_tm_netlist.v,$(PNR_DEFINES)) >$(GATE_DIR)/latency.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/latency.log; exit 1; }
	@grep -E '^(MEASURE|TEST|gate:)' $(GATE_DIR)/latency.log
	@grep -q '^TEST latency PASSED' $(GATE_DIR)/latency.log
	@grep -qE '^gate: control outputs known in [1-9]' $(GATE_DIR)/latency.log
