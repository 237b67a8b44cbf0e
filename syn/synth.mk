# ASAP7 synthesis with the stock OpenROAD flow (outside CI)
FLOW_HOME ?= /opt/orfs/flow
STA ?= sta
SYN_BUILD := $(abspath $(BUILD))/syn
SYN_THREADS ?= 4
SYN_ORFS = env TMPDIR=/tmp NUM_CORES=$(SYN_THREADS) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_BUILD)
SYN_RESULTS := $(SYN_BUILD)/results/asap7
SYN_NETLISTS = $(SYN_RESULTS)/lgn_llc_top/base/1_2_yosys.v $(SYN_RESULTS)/lgn_slice/base/1_2_yosys.v
syn_libs = $(shell $(SYN_ORFS) LGN_PART=top print-$(1)_LIB_FILES | sed -n 's/^$(1)_LIB_FILES: //p')

# The slice is synthesized once and instanced eight times under the synthesized top level,
# and the stitched netlist is timed with setup in the slow corner and hold in the fast one.
.PHONY: synth synth-slice synth-top synth-sta synth-report

synth: synth-slice synth-top
	$(MAKE) --no-print-directory synth-sta
	$(MAKE) --no-print-directory synth-report

synth-slice:
	$(SYN_ORFS) LGN_PART=slice synth

synth-top:
	$(SYN_ORFS) LGN_PART=top synth

synth-sta:
	mkdir -p $(SYN_BUILD)/sta
	LGN_LIBS="$(call syn_libs,WC)" LGN_NETLISTS="$(SYN_NETLISTS)" LGN_SDC=$(abspath syn/lgn_llc.sdc) \
	LGN_DELAY=max LGN_CORNER=WC LGN_REPORT=$(SYN_BUILD)/sta/setup_wc.rpt \
	LGN_PATHS=$(SYN_BUILD)/sta/setup_wc_paths.rpt \
	/usr/bin/time -v $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/sta/setup_wc.log 2>&1
	LGN_LIBS="$(call syn_libs,BC)" LGN_NETLISTS="$(SYN_NETLISTS)" LGN_SDC=$(abspath syn/lgn_llc.sdc) \
	LGN_DELAY=min LGN_CORNER=BC LGN_REPORT=$(SYN_BUILD)/sta/hold_bc.rpt \
	LGN_PATHS=$(SYN_BUILD)/sta/hold_bc_paths.rpt \
	/usr/bin/time -v $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/sta/hold_bc.log 2>&1

synth-report:
	python3 syn/report.py $(SYN_BUILD)
