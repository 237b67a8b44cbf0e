# Unit-by-unit ASAP7 layout of the 512-set slice with the stock OpenROAD flow (outside CI)
PNR_BUILD := $(abspath $(BUILD))/pnr
PNR_THREADS ?= $(NUM_CORES)
PNR_ORFS = env TMPDIR=/tmp NUM_CORES=$(PNR_THREADS) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_BUILD)

# Smallest first, at the sizes set in syn/pnr/config.mk
PNR_UNITS ?= lgn_maint lgn_axi_master lgn_slice_resp_ctrl lgn_ingress lgn_slice_resp_queue \
             lgn_tracker lgn_data_bank lgn_tag_pipe lgn_line_buffer

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS))

pnr:
	$(MAKE) --no-print-directory $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) --no-print-directory pnr-report

# Every layout starts from synthesis, because the flow does not synthesize again when only
# a unit's parameters in syn/pnr/config.mk have changed. Setup and hold are each read at
# both corners from the routed design and its extraction.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	rm -rf $(foreach stage,logs objects reports results,$(PNR_BUILD)/$(stage)/asap7/$*/base)
	$(PNR_ORFS) LGN_UNIT=$* finish
	for corner in WC BC; do \
	  LGN_CORNER=$$corner LGN_REPORT=$(PNR_BUILD)/reports/asap7/$*/base/signoff_$$corner.txt \
	  $(PNR_ORFS) LGN_UNIT=$* run RUN_SCRIPT=$(abspath syn/pnr/signoff.tcl) \
	    RUN_LOG_NAME_STEM=signoff_$$corner || exit 1; \
	done

pnr-report:
	python3 syn/pnr/report.py $(PNR_BUILD) $(PNR_UNITS)

# NETLIST TESTS
# Netlists are synthesized with each unit's layout settings and parameters, in their own
# flow variant so that a layout is never overwritten. The slice is synthesized whole at the
# reduced size given in syn/pnr/config.mk. Cells are mapped with the flow's area script,
# because its timing script takes hours on the whole slice.
NETLIST_UNITS ?= lgn_maint lgn_axi_master lgn_slice
NETLIST_BUILD := $(abspath $(BUILD))/netlist
NETLIST_ORFS = $(PNR_ORFS) FLOW_VARIANT=netlist ABC_AREA=1
NETLIST_RTL := $(shell grep -v '^-f' rtl/lgn_slice.f)
netlist_file = $(PNR_BUILD)/results/asap7/$(1)/netlist/1_2_yosys.v

NETLIST_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
# The bench with the reduced slice netlist in all eight slices took more than 19 GB to build
# and was stopped, so the top-level test runs with the maintenance engine's netlist unless
# NETLIST_TOP_UNIT=lgn_slice is given.
NETLIST_TOP_UNIT ?= lgn_maint
NETLIST_TOP_TEST ?= smoke_read_miss
NETLIST_SLICE_TOP = $(filter lgn_slice,$(NETLIST_TOP_UNIT))
NETLIST_JOBS ?= $(if $(NETLIST_SLICE_TOP),1,3)

.PHONY: netlist-test netlist-top $(addprefix netlist-xcheck-,$(NETLIST_UNITS))

netlist-test: $(addprefix netlist-xcheck-,$(NETLIST_UNITS))
	$(MAKE) --no-print-directory netlist-top

# The flow does not synthesize again when only the parameters change, so every netlist is
# synthesized from scratch once the configuration or the RTL is newer.
$(call netlist_file,%): syn/pnr/config.mk $(NETLIST_RTL)
	rm -rf $(foreach stage,logs objects reports results,$(PNR_BUILD)/$(stage)/asap7/$*/netlist)
	$(NETLIST_ORFS) LGN_UNIT=$* $@

$(addprefix netlist-xcheck-,$(NETLIST_UNITS)): netlist-xcheck-%: $(call netlist_file,%)
	dv/netlist/xcheck.sh $< $* $(NETLIST_BUILD)/$*

# One top-level test on the 512-set bench, with the netlist of NETLIST_TOP_UNIT in place of
# its RTL in all eight slices. The checkers bound to the units it holds are left out
# because they look at RTL signals. Verilator ignores the cell models' timing, so their
# specify blocks are stripped from a copy.
NETLIST_SLICE_UNITS := $(patsubst rtl/%.sv,%,$(filter-out rtl/lgn_pkg.sv,$(filter rtl/lgn_%.sv,$(NETLIST_RTL))))
NETLIST_TOP_DIR = $(NETLIST_BUILD)/top_$(NETLIST_TOP_UNIT)
NETLIST_INNER = $(if $(filter lgn_slice,$(NETLIST_TOP_UNIT)),lgn_slice $(NETLIST_SLICE_UNITS),$(NETLIST_TOP_UNIT))
space := $(subst ,, )
NETLIST_CELL_FILES := $(addprefix $(NETLIST_CELLS)/,$(foreach group,AO OA INVBUF SIMPLE,asap7sc7p5t_$(group)_RVT_TT_201020.v) \
	asap7sc7p5t_SEQ_RVT_TT_220101.v)

# BUILD SETTINGS
# The slice netlist is one flat module of cells, verilated once as the bench's slice block.
# Verilator's data-flow optimizer is left out, and the model is compiled without
# optimization, one file at a time and with its functions split, because an optimized
# build of the whole slice netlist took more than 19 GB. Note that the first Verilator
# run of the bench, which reads the whole netlist, still passes 10 GB with these settings.
NETLIST_OPT ?= $(if $(NETLIST_SLICE_TOP),-O0,-O2)
NETLIST_VERILATOR_FLAGS ?= $(if $(NETLIST_SLICE_TOP),-fno-dfg --output-split 4000 --output-split-cfuncs 400)

# The bench builds lgn_slice as a hierarchical block, and Verilator fails on a block that
# lacks a parameter its instance sets. A copy of the slice netlist therefore declares the
# parameters that lgn_llc passes, and leaves them unused.
netlist-top: $(call netlist_file,$(NETLIST_TOP_UNIT))
	mkdir -p $(NETLIST_TOP_DIR)/cells
	sed 's/^module lgn_slice(/module lgn_slice #(parameter SETS = 0, WAYS = 0, TRACKERS = 0) (/' \
	  $< > $(NETLIST_TOP_DIR)/netlist.v
	for cells in $(NETLIST_CELL_FILES); do \
	  sed '/^\s*specify\s*$$/,/^\s*endspecify\s*$$/d' $$cells > $(NETLIST_TOP_DIR)/cells/$$(basename $$cells) || exit 1; \
	done
	printf '%s\n' -Wno-PINNOTFOUND -Wno-TIMESCALEMOD -Wno-DECLFILENAME \
	  $(filter-out $(NETLIST_INNER:%=rtl/%.sv),$(NETLIST_RTL)) $(NETLIST_TOP_DIR)/netlist.v \
	  dv/netlist/lgn_macro_models.v \
	  $(addprefix $(NETLIST_TOP_DIR)/cells/,$(notdir $(NETLIST_CELL_FILES))) \
	  $(filter-out -f rtl/lgn_slice.f,$(file <rtl/lgn_llc.f)) \
	  $(shell grep -LE '^\s*bind\s+($(subst $(space),|,$(strip $(NETLIST_INNER))))\s' $(strip $(file <rtl/lgn_sim.f))) \
	  > $(NETLIST_TOP_DIR)/design.f
	LGN_DESIGN_F=$(NETLIST_TOP_DIR)/design.f LGN_JOBS=$(NETLIST_JOBS) LGN_OPT_FAST=$(NETLIST_OPT) \
	  LGN_TOP_FLAGS="$(NETLIST_VERILATOR_FLAGS)" \
	  bash dv/run_tests.sh $(NETLIST_TOP_DIR)/test '^$(NETLIST_TOP_TEST)$$' \
	  | tee $(NETLIST_TOP_DIR)/result.log
	grep -q '^1 passed, 0 failed$$' $(NETLIST_TOP_DIR)/result.log

# UNIT TIMING
# One unit synthesized alone, buffered and timed at both corners with the layout's unit
# SDC, without a layout. The size is the layout's unless LGN_PARAMS_<unit> is given on the
# command line (for example LGN_PARAMS_lgn_tracker="SETS 512" for the full tracker count).
# Paths that cross two units are bounded only by the port budgets of syn/pnr/lgn_unit.sdc.
UNIT_BUILD = $(PNR_BUILD)/unit/$*
UNIT_ORFS = $(PNR_ORFS) FLOW_VARIANT=unit
unit_libs = $(shell $(UNIT_ORFS) print-$(1)_LIB_FILES | sed -n 's/^$(1)_LIB_FILES: //p')

.PHONY: $(addprefix synth-unit-,$(PNR_UNITS))

$(addprefix synth-unit-,$(PNR_UNITS)): synth-unit-%:
	rm -rf $(foreach stage,logs objects reports results,$(PNR_BUILD)/$(stage)/asap7/$*/unit)
	mkdir -p $(UNIT_BUILD)
	$(UNIT_ORFS) LGN_UNIT=$* $(PNR_BUILD)/results/asap7/$*/unit/1_2_yosys.v
	LGN_NETLISTS=$(PNR_BUILD)/results/asap7/$*/unit/1_2_yosys.v LGN_DESIGN=$* \
	  LGN_SDC=$(abspath syn/pnr/lgn_unit.sdc) LGN_BUFFERED=$(UNIT_BUILD)/buffered.v \
	  $(UNIT_ORFS) LGN_UNIT=$* run RUN_SCRIPT=$(abspath syn/buffer.tcl) RUN_LOG_NAME_STEM=buffer \
	  > $(UNIT_BUILD)/buffer.log 2>&1
	wc_libs="$(call unit_libs,WC)"; bc_libs="$(call unit_libs,BC)"; \
	for run in max:WC:setup_wc min:BC:hold_bc; do \
	  IFS=: read -r delay corner name <<< "$$run"; \
	  libs=$$wc_libs; [ $$corner = WC ] || libs=$$bc_libs; \
	  for netlist in unbuffered:$(PNR_BUILD)/results/asap7/$*/unit/1_2_yosys.v buffered:$(UNIT_BUILD)/buffered.v; do \
	    LGN_LIBS="$$libs" LGN_NETLISTS=$${netlist#*:} LGN_DESIGN=$* \
	    LGN_SDC=$(abspath syn/pnr/lgn_unit.sdc) LGN_DELAY=$$delay \
	    LGN_REPORT=$(UNIT_BUILD)/$${name}_$${netlist%%:*}.rpt \
	    LGN_PATHS=$(UNIT_BUILD)/$${name}_$${netlist%%:*}_paths.rpt LGN_PATH_COUNT=30 \
	    $(STA) -no_init -no_splash -exit syn/sta.tcl > $(UNIT_BUILD)/$${name}_$${netlist%%:*}.log 2>&1 || exit 1; \
	  done; \
	done
	head -n 4 $(UNIT_BUILD)/*_buffered.rpt $(UNIT_BUILD)/*_unbuffered.rpt
