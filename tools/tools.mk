# Tool commands of the flow. Everything that names the simulator, the synthesis tool, the router or the
# equivalence checker lives here; the project Makefile only uses these variables.

SIM_TOOL := poppy

# one simulation run; the regression script fills in the fields in braces
SIM_RUN := $(SIM_TOOL) sim -f {filelist} --top {top} --seed {seed} {defines} {random_init} +TEST={test} +SEED={seed}

# random start state of the design under test
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module ro_tm

SIM_DEFINE_PREFIX := +define+

# structural check of the whole design: no latch, loop, undriven or multiply driven net
ELAB_TOOL := gatesyn
ELAB_RUN = $(ELAB_TOOL) lint --top ro_tm --rules chip --no-latches --clock clk --reset rst_n

tool-versions:
	@$(SIM_TOOL) --version
	@$(ELAB_TOOL) --version

# full-size synthesis at the slow corner
SYNTH_TOOL := gatesyn
SYNTH_RUN = $(SYNTH_TOOL) tools/synth.tcl
