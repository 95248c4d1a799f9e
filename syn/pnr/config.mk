# Layout settings for OpenROAD-flow-scripts on ASAP7. The make call names the
# layout (PNR_LAYOUT), its top module (PNR_TOP) and the gate-level netlist
# (PNR_NETLIST).

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_LAYOUT)

PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_CONFIG_DIR)layout.sdc

# MACROS
# Only the macros that the netlist instantiates are read.
PNR_MACROS := $(sort $(shell grep -ohE '\<fake(ram7?|regfile)_[0-9]+x[0-9]+\>' $(PNR_NETLIST)))

export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# The 5 um halo gives the pin columns of the RAM macros room to escape. At 2 um
# the router left twice as many violations at their edges.
export MACRO_PLACE_HALO = 5 5

# CORNERS
# Placement and repair work at the slow corner, and both corners are timed.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# HOOKS
# The reset tree is built at placement. Until then the clear and preset pins of
# the registers hang on one unbuffered net, so the floorplan's timing repair
# leaves them out.
export PRE_FLOORPLAN_TCL   = $(PNR_CONFIG_DIR)reset_pins_off.tcl
export POST_FLOORPLAN_TCL  = $(PNR_CONFIG_DIR)reset_pins_on.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)signoff.tcl
