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
