# layout under OpenROAD-flow-scripts with laypnr in place of openroad
PNR_TOOL := laypnr
PNR_EXE = $(shell command -v $(PNR_TOOL))
PNR_CORES ?= 4
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

# synthesis for the layout keeps its inner stages, which guide the equivalence check;
# $(1) is the stage folder, $(2) the size macros and $(3) the top module
PNR_SYNTH_RUN = SYNTH_THREADS=$(PNR_CORES) SYNTH_STAGES=$(1) SYNTH_DEFINES='$(2)' SYNTH_TOP=$(3) \
  $(SYNTH_TOOL) tools/synth.tcl

# equivalence of a netlist with the RTL, macros compared at their pins
EQ_THREADS ?= 4
# $(1) is the size macros and $(2) the top module
EQ_RUN = EQ_THREADS=$(EQ_THREADS) EQ_DEFINES='$(1)' EQ_TOP=$(2) tools/equivalence.sh

# the netlist from unknown start values in the simulator, with the platform's cell models
GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)
GATE_SIM_RUN = $(SIM_TOOL) sim -f dv/gate/gate.f $(GATE_CELL_MODELS) $(1) --top ro_tm_tb -nospecify \
  $(addprefix +define+,$(2)) --seed 1 +TEST=latency +SEED=1
