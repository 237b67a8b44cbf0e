# Logone-LLC build and check targets
SHELL := /bin/bash
BUILD ?= build
NUM_CORES ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

TOP_F := rtl/lgn_llc.f
SIM_F := rtl/lgn_sim.f
LINT_VLT := rtl/lint/verilator.vlt

.PHONY: all ci lint lint-llc lint-slice lint-sim lint-slang test elab model synth pnr mutants clean

all: ci

ci: lint test elab

# LINT
# Each shipped configuration and the simulation build (design and bound checkers) are
# linted once, side by side. Verilator's lint runs its whole optimizer; -fno-dfg leaves out
# the data-flow optimizer, which reports nothing and takes a third of the time. Without the
# other optimizations, false combinational loops would be reported, so they stay on.
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall -fno-dfg $(LINT_VLT)
LINT_RUNS := lint-llc lint-slice lint-sim lint-slang

lint:
	$(MAKE) --no-print-directory -j$(words $(LINT_RUNS)) -O $(LINT_RUNS)

lint-llc:
	$(VERILATOR_LINT) -f $(TOP_F) --top-module lgn_llc -GSETS=2048

lint-slice:
	$(VERILATOR_LINT) -f $(TOP_F) --top-module lgn_slice -GSETS=512

lint-sim:
	$(VERILATOR_LINT) -f $(TOP_F) -f $(SIM_F) --top-module lgn_llc -GSETS=512

lint-slang:
	$(SLANG) -q -f $(TOP_F) --top lgn_llc -G SETS=2048
	$(SLANG) -q -f $(TOP_F) --top lgn_slice -G SETS=512
	$(SLANG) -q -f $(TOP_F) -f $(SIM_F) --top lgn_llc -G SETS=512

# TESTS
test:
	LGN_TEST_TIMEOUT=900 bash dv/run_tests.sh $(BUILD)/test

# ELABORATION CHECK
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log syn/elab.ys

# PROTOCOL MODELS (outside CI)
-include model/model.mk

# SYNTHESIS (outside CI)
include syn/synth.mk

# MUTANTS
mutants:
	bash scripts/mutants.sh run $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
