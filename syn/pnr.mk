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

.PHONY: netlist-test netlist-xcheck-slice $(addprefix netlist-xcheck-,$(NETLIST_UNITS))

netlist-test: $(addprefix netlist-xcheck-,$(NETLIST_UNITS))

$(addprefix netlist-xcheck-,$(NETLIST_UNITS)): netlist-xcheck-%:
	$(PNR_ORFS) LGN_UNIT=$* synth
	dv/netlist/xcheck.sh $(PNR_BUILD)/results/asap7/$*/base/1_2_yosys.v $* $(NETLIST_BUILD)/$*

netlist-xcheck-slice:
	dv/netlist/xcheck.sh $(SYN_SLICE_NETLIST) lgn_slice $(NETLIST_BUILD)/lgn_slice
