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

.PHONY: all ci lint lint-llc lint-sim lint-small lint-small-sim lint-slang lint-slang-llc lint-slang-sim lint-slang-small test elab model synth pnr mutants coverage formal formal-deep clean

all: ci

ci: lint test elab mutants

# LINT
# The shipped top (lgn_llc at 2048 sets) and the simulation build (lgn_llc at 512 sets with
# the bound checkers) are each linted once by Verilator and once by slang, side by side.
# lgn_llc hands lgn_slice its own SETS, WAYS and TRACKERS, so the simulation build lints
# the shipped 512-set slice as well, and no run of its own repeats that work. A signal
# that only a checker reads is still reported as unused by the 2048-set run, which has no
# checkers. Verilator's lint runs its whole optimizer; -fno-dfg leaves out the data-flow
# optimizer, which reports nothing and takes a third of the time. Without the other
# optimizations, false combinational loops would be reported, so they stay on.
# The formal proofs build one lgn_slice at the smallest size (4 sets, 4 ways, 9 trackers),
# which Verilator lints without and with the checkers and slang with them.
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall -fno-dfg $(LINT_VLT)
SMALL_SLICE := -GSETS=4 -GWAYS=4 -GTRACKERS=9
SMALL_SLICE_SLANG := -G SETS=4 -G WAYS=4 -G TRACKERS=9
LINT_RUNS := lint-llc lint-sim lint-slang-llc lint-slang-sim lint-small lint-small-sim \
	lint-slang-small

lint:
	$(MAKE) --no-print-directory -j$(words $(LINT_RUNS)) -O $(LINT_RUNS)

lint-llc:
	$(VERILATOR_LINT) -f $(TOP_F) --top-module lgn_llc -GSETS=2048

lint-sim:
	$(VERILATOR_LINT) -f $(TOP_F) -f $(SIM_F) --top-module lgn_llc -GSETS=512

lint-small:
	$(VERILATOR_LINT) -f $(TOP_F) --top-module lgn_slice $(SMALL_SLICE)

lint-small-sim:
	$(VERILATOR_LINT) -f $(TOP_F) -f $(SIM_F) --top-module lgn_slice $(SMALL_SLICE)

lint-slang: lint-slang-llc lint-slang-sim lint-slang-small

lint-slang-llc:
	$(SLANG) -q -f $(TOP_F) --top lgn_llc -G SETS=2048

lint-slang-sim:
	$(SLANG) -q -f $(TOP_F) -f $(SIM_F) --top lgn_llc -G SETS=512

lint-slang-small:
	$(SLANG) -q -f $(TOP_F) -f $(SIM_F) --top lgn_slice $(SMALL_SLICE_SLANG)

# TESTS
# COVERAGE=1 builds the benches with coverage points, in a folder of their own
COVERAGE ?= 0
TEST_DIR := $(BUILD)/test$(if $(filter 1,$(COVERAGE)),_cov)

test:
	LGN_TEST_TIMEOUT=900 LGN_COVERAGE=$(COVERAGE) bash dv/run_tests.sh $(TEST_DIR)

# COVERAGE
# Merges the databases of the last make test COVERAGE=1 and checks them against the targets
coverage:
	python3 dv/coverage/lgn_cov_report.py $(BUILD)/test_cov/coverage $(BUILD)/coverage

# FORMAL
formal:
	bash formal/run_formal.sh $(BUILD)/formal

# DEEPER SLICE PROOFS (outside CI)
# Each task is stopped after 45 minutes and at 3 GiB of memory a process.
# FORMAL_DEEP_TASKS selects tasks by name, as the pattern of run_formal.sh does.
FORMAL_DEEP_JOBS ?= 2
FORMAL_DEEP_TASKS ?= .

formal-deep:
	ulimit -v 3145728; LGN_FORMAL_LIST=deep LGN_FORMAL_JOBS=$(FORMAL_DEEP_JOBS) \
		LGN_FORMAL_TIMEOUT=2700 bash formal/run_formal.sh $(BUILD)/formal_deep '$(FORMAL_DEEP_TASKS)'

# ELABORATION CHECK
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log syn/elab.ys

# PROTOCOL MODELS (outside CI)
-include model/model.mk

# SYNTHESIS (outside CI)
include syn/synth.mk

# LAYOUT (outside CI)
include syn/pnr.mk

# MUTANTS
mutants:
	bash scripts/mutants.sh run $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
