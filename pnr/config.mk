# Layout of one unit of the 96-lane build on the flow's asap7 platform.
# make pnr sets PNR_UNIT, PNR_NETLIST and the flow's WORK_HOME for each unit.

PNR_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_HOME)/ssn_unit.sdc

# RAM macros of the wrappers
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib))
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners, both timed for setup and hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
# The input unit's two history buffers are each one 2048 x 39 macro, 166.6 um
# tall, taller than the side of the square core that this rule gives the unit,
# so its core is made twice as tall as it is wide
ifeq ($(PNR_UNIT),ssn_ingress)
export CORE_ASPECT_RATIO = 2
endif
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Hooks
export PRE_CTS_TCL = $(PNR_HOME)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/signoff.tcl
