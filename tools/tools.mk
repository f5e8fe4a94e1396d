# Commands of the team's simulator, synthesis, router and equivalence tools.
# The project Makefile includes this file and names none of them itself.

SIM_RUN := tools/sim.sh

# Design read by synthesis: no latch, loop, undriven or multiply driven net,
# and no read that can pass the end of an array
ELAB_CMD = tools/elab.sh --rules chip --no-latches --portable --top ssn_top

# Macro models are read as trusted black boxes
ELAB_MACROS = $(foreach m,$(MACRO_MODELS),--ours $(m)) --empty-blackboxes

# Commands that the checks call
TOOL_COMMANDS := poppy gatesyn

# Synthesis at the slow corner: make synth
SYNTH_THREADS ?= 3
SYNTH_EFFORT ?= medium
SYNTH_FIGURES ?= hand_over 0
SYNTH_CMD = gatesyn --run-record $(SYNTH_DIR)/run.json tools/synth.tcl $(TOP) $(RTL_LIST) $(SYNTH_SDC) \
  $(SYNTH_DIR) $(SYNTH_THREADS) $(SYNTH_EFFORT) "$(SYNTH_UNITS)" "$(SYNTH_FIGURES)" $(SYNTH_PARAMS)
SYNTH_TABLE = $(PYTHON) tools/synth_table.py $(SYNTH_DIR) $(SYNTH_UNITS)

# Gate-level run: the netlist of one build in the simulator with the
# platform's cell models, timing checks off: make gls
GLS_PARAMS ?= LANES=96
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GLS_CELL_DIR)/empty.v
GLS_SYNTH_CMD = gatesyn --run-record $(GLS_DIR)/run.json tools/synth.tcl $(TOP) $(RTL_LIST) $(SYNTH_SDC) \
  $(GLS_DIR) $(SYNTH_THREADS) low "$(SYNTH_UNITS)" "$(SYNTH_FIGURES)" $(GLS_PARAMS)
GLS_SIM_CMD = tools/sim.sh $(GLS_DIR)/run tb_top 1 dv/top/gls/tb_top_gls.f $(GLS_DIR)/$(TOP).v \
  $(addprefix -v ,$(GLS_CELL_MODELS)) -nospecify +define+SSN_NETLIST $(addprefix -G ,$(GLS_PARAMS)) \
  +data=$(GLS_DIR)/run

# Layout of one unit: make pnr sets PNR_UNIT, PNR_UNIT_DIR and PNR_UNIT_PARAMS.
# The flow runs under laypnr, from gatesyn's netlist of the unit, and eqcheck
# proves the routed netlist against the RTL.
PNR_CORES ?= 3
PNR_SYNTH_EFFORT ?= medium
PNR_EQ_WALL ?= 3600
PNR_FLOW_RESULTS = $(PNR_UNIT_DIR)/flow/results/asap7/$(PNR_UNIT)/base
PNR_SYNTH_CMD = gatesyn --run-record $(PNR_UNIT_DIR)/synth_run.json tools/pnr_synth.tcl $(PNR_UNIT) $(RTL_LIST) \
  $(PNR_SDC) $(PNR_UNIT_DIR)/synth $(PNR_CORES) $(PNR_SYNTH_EFFORT) $(PNR_UNIT_PARAMS)
PNR_FLOW_CMD = env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -C $(PNR_UNIT_DIR)/flow -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(PNR_UNIT_DIR)/flow OPENROAD_EXE=$(or $(shell command -v laypnr),$(error laypnr is not on PATH)) \
  NUM_CORES=$(PNR_CORES) PNR_UNIT=$(PNR_UNIT) PNR_NETLIST=$(PNR_UNIT_DIR)/synth/$(PNR_UNIT).v
PNR_EQ_CMD = tools/pnr_eq.sh $(PNR_UNIT) $(PNR_UNIT_DIR)/synth $(PNR_FLOW_RESULTS)/6_final.v $(PNR_UNIT_DIR)/eq \
  $(PNR_EQ_WALL) $(PNR_CORES)
