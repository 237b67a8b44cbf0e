# Unit-by-unit ASAP7 layout of the 512-set slice with the stock OpenROAD flow (outside CI)
PNR_BUILD := $(abspath $(BUILD))/pnr
PNR_THREADS ?= $(NUM_CORES)
PNR_ORFS = env TMPDIR=/tmp NUM_CORES=$(PNR_THREADS) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_BUILD)

# Smallest first. The trackers are last because their 64 entries are fixed by the package.
PNR_UNITS ?= lgn_maint lgn_axi_master lgn_line_buffer lgn_ingress lgn_slice_resp \
             lgn_tag_pipe lgn_data_array lgn_tracker

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS))

pnr:
	$(MAKE) --no-print-directory $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) --no-print-directory pnr-report

# Setup and hold are each read at both corners from the routed design and its extraction.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	$(PNR_ORFS) LGN_UNIT=$* finish
	for corner in WC BC; do \
	  LGN_CORNER=$$corner LGN_REPORT=$(PNR_BUILD)/reports/asap7/$*/base/signoff_$$corner.txt \
	  $(PNR_ORFS) LGN_UNIT=$* run RUN_SCRIPT=$(abspath syn/pnr/signoff.tcl) \
	    RUN_LOG_NAME_STEM=signoff_$$corner || exit 1; \
	done

pnr-report:
	python3 syn/pnr/report.py $(PNR_BUILD) $(PNR_UNITS)

# NETLIST TESTS
# Each unit netlist is the one its layout starts from. The slice netlist is the one that
# synth-slice writes.
NETLIST_UNITS ?= lgn_maint lgn_axi_master
NETLIST_BUILD := $(abspath $(BUILD))/netlist

NETLIST_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_TOP_UNIT ?= lgn_maint
NETLIST_TOP_TEST ?= smoke_read_miss

.PHONY: netlist-test netlist-top netlist-xcheck-slice $(addprefix netlist-xcheck-,$(NETLIST_UNITS))

netlist-test: $(addprefix netlist-xcheck-,$(NETLIST_UNITS)) netlist-top

# One top-level test on the 512-set bench, with the unit's netlist in place of its RTL in all
# eight slices. Its bound checker looks inside the RTL, so it is left out. The netlist module
# has no SETS parameter and the cell models carry specify blocks and a timescale, which
# Verilator reports and ignores.
netlist-top:
	$(PNR_ORFS) LGN_UNIT=$(NETLIST_TOP_UNIT) synth
	mkdir -p $(NETLIST_BUILD)/top
	{ echo -Wno-SPECIFYIGN -Wno-PINNOTFOUND -Wno-TIMESCALEMOD -Wno-DECLFILENAME; \
	  grep -v 'rtl/$(NETLIST_TOP_UNIT)\.sv' rtl/lgn_slice.f; \
	  echo $(PNR_BUILD)/results/asap7/$(NETLIST_TOP_UNIT)/base/1_2_yosys.v; \
	  ls $(NETLIST_CELLS)/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE}_RVT_TT_201020.v \
	    $(NETLIST_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v; \
	  grep -v '^-f' rtl/lgn_llc.f; \
	  grep -v 'rtl/chk/$(NETLIST_TOP_UNIT)_chk\.sv' rtl/lgn_sim.f; } > $(NETLIST_BUILD)/top/design.f
	LGN_DESIGN_F=$(NETLIST_BUILD)/top/design.f bash dv/run_tests.sh $(NETLIST_BUILD)/top/test \
	  '^$(NETLIST_TOP_TEST)$$' | tee $(NETLIST_BUILD)/top/result.log
	grep -q '^1 passed, 0 failed$$' $(NETLIST_BUILD)/top/result.log

$(addprefix netlist-xcheck-,$(NETLIST_UNITS)): netlist-xcheck-%:
	$(PNR_ORFS) LGN_UNIT=$* synth
	dv/netlist/xcheck.sh $(PNR_BUILD)/results/asap7/$*/base/1_2_yosys.v $* $(NETLIST_BUILD)/$*

netlist-xcheck-slice:
	dv/netlist/xcheck.sh $(SYN_SLICE_NETLIST) lgn_slice $(NETLIST_BUILD)/lgn_slice
