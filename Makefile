# Susono-OFDM build targets
include tools/tools.mk
include formal/formal.mk

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

TOP := ssn_top
RTL_LIST := rtl/ssn.f
MACRO_LIST := rtl/common/macros/macros.f
MACRO_MODELS := $(addprefix rtl/common/macros/,$(shell cat $(MACRO_LIST)))
LINT_WAIVERS := rtl/lint/waivers.vlt

# Shipped builds: name and parameter overrides
BUILDS := default lanes96 lanes192 ant1 ant4 llr5 llr7 depth4 depth32 soft0 soft16
PARAMS_default :=
PARAMS_lanes96 := LANES=96
PARAMS_lanes192 := LANES=192
PARAMS_ant1 := NANT=1
PARAMS_ant4 := NANT=4
PARAMS_llr5 := LLR_W=5
PARAMS_llr7 := LLR_W=7
PARAMS_depth4 := DESC_DEPTH=4
PARAMS_depth32 := DESC_DEPTH=32
PARAMS_soft0 := SOFT_ENTRIES=0
PARAMS_soft16 := SOFT_ENTRIES=16

.PHONY: all lint lint-verilator lint-slang test coverage regress elab mutants fer synth synth-units gls pnr pnr-unit clean \
  check-tools

all: lint test elab

# Per-build checks, run in parallel: lint-verilator-default, elab-ant4, ...
LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))
ELAB_BUILDS := $(addprefix elab-,$(BUILDS))
.PHONY: $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB_BUILDS)

lint:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(LINT_VERILATOR) $(LINT_SLANG)

lint-verilator:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(LINT_VERILATOR)

lint-slang:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	@echo "verilator lint: $*"
	@verilator --lint-only -Wall $(LINT_WAIVERS) -F $(RTL_LIST) -F $(MACRO_LIST) --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*))

$(LINT_SLANG): lint-slang-%:
	@echo "slang lint: $*"
	@slang --quiet -Werror -F $(RTL_LIST) -F $(MACRO_LIST) --top $(TOP) $(addprefix -G ,$(PARAMS_$*))

elab:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(ELAB_BUILDS)

$(ELAB_BUILDS): elab-%:
	@echo "elaboration: $*"
	@$(ELAB_CMD) $(ELAB_MACROS) $(addprefix -G ,$(PARAMS_$*)) -F $(RTL_LIST)

# Verilator builds share one compiler cache, so a model or runtime object that another build
# already compiled is not compiled again
export SSN_CCACHE_DIR := $(abspath $(BUILD))/ccache

# Verilator models are built with coverage unless COVERAGE=0, for make coverage
COVERAGE ?= 1
TEST_OPTIONS := $(if $(filter 1,$(COVERAGE)),--coverage)

# A passed test, mutant or proof keeps its logs, coverage data and status. KEEP=1 keeps its
# models, vectors and work folders too.
KEEP ?= 0
KEEP_OPTIONS := $(if $(filter 1,$(KEEP)),--keep-all)

test:
	$(PYTHON) dv/run.py -j $(JOBS) $(TEST_OPTIONS) $(KEEP_OPTIONS) --build $(abspath $(BUILD))/test

# Line, branch and cover-point coverage of the last make test
coverage:
	$(PYTHON) scripts/coverage.py --build $(abspath $(BUILD))/test

# Long constrained-random seeds on every shipped build, outside CI
regress:
	$(PYTHON) dv/run.py --tier long --filter '^rand_long_' -j $(JOBS) --build $(abspath $(BUILD))/regress

mutants:
	$(PYTHON) scripts/mutants.py run -j $(JOBS) $(KEEP_OPTIONS) --build $(abspath $(BUILD))/mutants

# Frame error rate sweeps of the decoder, outside CI: one transmission and two combined in the
# soft buffer (FER_SWEEP=single or combined runs one of them)
FER_JOBS ?= 3
FER_SWEEP ?= both
fer:
	$(PYTHON) dv/fer/run_fer.py -j $(FER_JOBS) --sweep $(FER_SWEEP) --build $(abspath $(BUILD))/fer

# Full-size synthesis of the default build, one netlist module per unit
SYNTH_DIR := $(abspath $(BUILD))/synth
SYNTH_SDC := syn/ssn_top.sdc
SYNTH_PARAMS := $(PARAMS_default)
SYNTH_UNITS := ssn_ctl ssn_ingress ssn_sync ssn_fft ssn_pilot ssn_chest ssn_eq ssn_demap ssn_deint \
  ssn_ldpc ssn_out

synth:
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }
	$(SYNTH_TABLE)

# Each unit synthesized alone by the same script, as its own top, outside CI
SYNTH_UNIT_JOBS ?= 2
SYNTH_ALONE := $(addprefix synth-alone-,$(SYNTH_UNITS))
.PHONY: $(SYNTH_ALONE)

synth-units:
	@$(MAKE) --no-print-directory -j $(SYNTH_UNIT_JOBS) --output-sync=target $(SYNTH_ALONE)

$(SYNTH_ALONE): synth-alone-%:
	@echo "synthesis alone: $*"
	@$(MAKE) --no-print-directory synth TOP=$* SYNTH_UNITS=$* BUILD=$(abspath $(BUILD))/alone/$*

# Gate-level run, outside CI: the 96-lane build synthesized for simulation and
# started from X, one QPSK burst checked at the pins against the model
GLS_DIR := $(abspath $(BUILD))/gls
GLS_SCENARIO ?= qpsk

gls:
	rm -rf $(GLS_DIR)
	mkdir -p $(GLS_DIR)/run
	$(GLS_SYNTH_CMD) > $(GLS_DIR)/synth.log 2>&1 || { tail -n 20 $(GLS_DIR)/synth.log; exit 1; }
	cd $(GLS_DIR)/run && SSN_ROOT=$(CURDIR) $(PYTHON) $(CURDIR)/dv/model/gen_burst.py \
	  --scenario $(GLS_SCENARIO) --seed 1 && SSN_ROOT=$(CURDIR) $(PYTHON) $(CURDIR)/dv/top/gen_plan.py
	$(GLS_SIM_CMD) > $(GLS_DIR)/sim.log 2>&1 || { tail -n 40 $(GLS_DIR)/sim.log; exit 1; }
	@grep -q "TEST PASSED" $(GLS_DIR)/sim.log || { tail -n 40 $(GLS_DIR)/sim.log; exit 1; }
	@grep "TEST PASSED" $(GLS_DIR)/sim.log

# Layout unit by unit at the 96-lane build, outside CI
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CONFIG := pnr/config.mk
PNR_SDC := pnr/ssn_unit.sdc
PNR_BUILD := NANT=2 LLR_W=6 LANES=96 DESC_DEPTH=16
PNR_UNITS ?= ssn_out ssn_demap ssn_ingress ssn_ctl ssn_pilot ssn_eq ssn_fft ssn_deint ssn_sync ssn_chest ssn_ldpc

# Build parameters that ssn_top passes to each unit
PNR_TAKES_ssn_ctl := NANT LLR_W LANES DESC_DEPTH
PNR_TAKES_ssn_ingress := NANT
PNR_TAKES_ssn_sync := NANT
PNR_TAKES_ssn_fft := NANT
PNR_TAKES_ssn_pilot := NANT
PNR_TAKES_ssn_chest := NANT
PNR_TAKES_ssn_eq := NANT
PNR_TAKES_ssn_demap := LLR_W
PNR_TAKES_ssn_deint := LANES LLR_W
PNR_TAKES_ssn_ldpc := LANES LLR_W
PNR_TAKES_ssn_out := LANES
PNR_UNIT_DIR = $(PNR_DIR)/$(PNR_UNIT)
PNR_UNIT_PARAMS = $(filter $(addsuffix =%,$(PNR_TAKES_$(PNR_UNIT))),$(PNR_BUILD))

# PNR_JOBS units at a time, each in its own folder; a failed step is noted and
# the table tells which
PNR_JOBS ?= 1
PNR_ONE := $(addprefix pnr-one-,$(PNR_UNITS))
.PHONY: $(PNR_ONE)

pnr:
	@mkdir -p $(PNR_DIR)
	@$(MAKE) --no-print-directory -j $(PNR_JOBS) --output-sync=target $(PNR_ONE)
	$(PYTHON) pnr/pnr_table.py $(PNR_DIR) $(PNR_UNITS)

$(PNR_ONE): pnr-one-%:
	@$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$* || echo "$*: a step failed"

pnr-unit:
	@test -n "$(PNR_TAKES_$(PNR_UNIT))" || { echo "unknown unit: $(PNR_UNIT)"; exit 1; }
	rm -rf $(PNR_UNIT_DIR)
	mkdir -p $(PNR_UNIT_DIR)/flow
	@echo "synthesis: $(PNR_UNIT) $(PNR_UNIT_PARAMS)"
	@$(PNR_SYNTH_CMD) > $(PNR_UNIT_DIR)/synth.log 2>&1 || { tail -n 20 $(PNR_UNIT_DIR)/synth.log; exit 1; }
	@echo "layout: $(PNR_UNIT)"
	@$(PNR_FLOW_CMD) > $(PNR_UNIT_DIR)/flow.log 2>&1 || { tail -n 20 $(PNR_UNIT_DIR)/flow.log; exit 1; }
	@echo "equivalence: $(PNR_UNIT)"
	@$(PNR_EQ_CMD) > $(PNR_UNIT_DIR)/eq.log 2>&1 || { tail -n 20 $(PNR_UNIT_DIR)/eq.log; exit 1; }

check-tools:
	@for t in $(TOOL_COMMANDS); do command -v $$t > /dev/null || { echo "missing tool: $$t"; exit 1; }; done

clean:
	rm -rf $(BUILD)
