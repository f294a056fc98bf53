# the whole design, or a unit given on the command line
export DESIGN_NAME = ro_tm
export PLATFORM = asap7

# the netlist of synthesis is given on the command line
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
endif
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))ro_tm.sdc

# macros are taken from the netlist, so the list follows the RAM wrappers (none at the proof size)
MACRO_NAMES := $(sort $(shell grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' $(SYNTH_NETLIST_FILES)))
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair aims past zero, because the extraction after detailed routing differs from the
# estimate of global routing that the last repair sees. Without a margin the proof size ended
# 1.5 ps short of hold at BC on 190 endpoints. ro_fbuf ended short of setup at WC on 29 endpoints
# with a setup margin of 20 ps, and on 6 with 50 ps.
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 50
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold_repair.tcl

# floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Macros stand in columns with rows cut for 12 um beside each, where the router brings the pin
# wires up to M5. With rows up to 2 um from the pins, a column of narrow macros kept DRC faults.
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl
export MACRO_ROWS_HALO_X = 12

export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_report.tcl
