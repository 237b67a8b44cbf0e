# ASAP7 synthesis with the stock OpenROAD flow (outside CI)
FLOW_HOME ?= /opt/orfs/flow
STA ?= sta
SYN_BUILD := $(abspath $(BUILD))/syn
SYN_THREADS ?= 3
SYN_ORFS = env TMPDIR=/tmp NUM_CORES=$(SYN_THREADS) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_BUILD)
SYN_RESULTS := $(SYN_BUILD)/results/asap7
SYN_STA := $(SYN_BUILD)/sta
SYN_SLICE_NETLIST := $(SYN_RESULTS)/lgn_slice/base/1_2_yosys.v
SYN_TOP_NETLIST := $(SYN_RESULTS)/lgn_llc_top/base/1_2_yosys.v
SYN_SLICE_BUFFERED := $(SYN_STA)/lgn_slice_buffered.v
SYN_DIST_BUFFERED := $(SYN_STA)/lgn_dist_buffered.v
SYN_REGS_BUFFERED := $(SYN_STA)/lgn_regs_buffered.v
SYN_TOP_BUFFERED := $(SYN_TOP_NETLIST) $(SYN_DIST_BUFFERED) $(SYN_REGS_BUFFERED) \
	$(SYN_SLICE_BUFFERED)
syn_libs = $(shell $(SYN_ORFS) LGN_PART=top print-$(1)_LIB_FILES | sed -n 's/^$(1)_LIB_FILES: //p')

# One STA run: design, netlists, SDC, delay, corner, report name, paths in full
define syn_sta
	mkdir -p $(SYN_STA)
	LGN_LIBS="$(call syn_libs,$(5))" LGN_NETLISTS="$(2)" LGN_DESIGN=$(1) LGN_SDC=$(abspath $(3)) \
	LGN_DELAY=$(4) LGN_REPORT=$(SYN_STA)/$(6).rpt LGN_PATHS=$(SYN_STA)/$(6)_paths.rpt \
	LGN_PATH_COUNT=$(7) /usr/bin/time -v $(STA) -no_init -no_splash -exit syn/sta.tcl \
	> $(SYN_STA)/$(6).log 2>&1
endef

# One buffering run of the flow's repair_design: part, netlist, module, SDC, buffered netlist,
# log name
define syn_buffer
	mkdir -p $(SYN_STA)
	LGN_NETLISTS="$(2)" LGN_DESIGN='$(3)' LGN_SDC=$(abspath $(4)) LGN_BUFFERED=$(5) \
	$(SYN_ORFS) LGN_PART=$(1) run RUN_SCRIPT=$(abspath syn/buffer.tcl) RUN_LOG_NAME_STEM=$(6) \
	> $(SYN_STA)/$(6).log 2>&1
endef

# The top level is synthesized with the slice as a black box and timed with the slice
# netlist linked into each of its eight instances. Setup and recovery are checked in the
# slow corner, hold and removal in the fast one. One slice takes OpenSTA up to 2.9 GB, and
# the top level with eight up to 19.7 GB, so synth-sta-top needs a machine of that size
# with nothing else running.
# Timing before placement leaves high-fanout nets unbuffered. Each part is therefore also
# timed after the flow's buffering, and the clock target and the reset release are judged
# on that figure. The flow's buffering of the whole top level, with each slice as an empty
# module, drops the slices' one-bit port connections. The top level is therefore buffered
# in three parts instead: the slice, u_dist and u_regs. Each part has its inputs buffered
# first, so the nets left between the parts are point to point or drive a few buffered
# inputs (the synchronized reset reaches ten). u_rst_sync is timed as synthesized.
.PHONY: synth synth-slice synth-top synth-sta synth-sta-slice synth-sta-top synth-report \
	synth-buffer-slice synth-buffer-top

synth: synth-slice synth-top
	$(MAKE) --no-print-directory synth-sta
	$(MAKE) --no-print-directory synth-report

synth-slice:
	$(SYN_ORFS) LGN_PART=slice synth

# The top level stops at its netlist, because the flow's database step needs a LEF
# abstract of the slice, which does not exist before the slice layout.
synth-top:
	$(SYN_ORFS) LGN_PART=top $(SYN_TOP_NETLIST)

synth-sta:
	$(MAKE) --no-print-directory synth-sta-slice
	$(MAKE) --no-print-directory synth-sta-top

synth-buffer-slice: $(SYN_SLICE_BUFFERED)

$(SYN_SLICE_BUFFERED): $(SYN_SLICE_NETLIST) syn/buffer.tcl syn/lgn_slice.sdc
	$(call syn_buffer,slice,$(SYN_SLICE_NETLIST),lgn_slice,syn/lgn_slice.sdc,$@,lgn_slice_buffer)

# The top-level parts are buffered from the top netlist under the top level's SDC, which
# gives them the clock and the drive and load of their ports. Its port budgets name only
# top-level ports, so they match nothing here, and repair_design does not need them.
synth-buffer-top: $(SYN_DIST_BUFFERED) $(SYN_REGS_BUFFERED)

$(SYN_DIST_BUFFERED): $(SYN_TOP_NETLIST) syn/buffer.tcl syn/lgn_llc.sdc
	$(call syn_buffer,top,$(SYN_TOP_NETLIST),lgn_dist$$lgn_llc.u_dist,syn/lgn_llc.sdc,$@,lgn_dist_buffer)

$(SYN_REGS_BUFFERED): $(SYN_TOP_NETLIST) syn/buffer.tcl syn/lgn_llc.sdc
	$(call syn_buffer,top,$(SYN_TOP_NETLIST),lgn_regs$$lgn_llc.u_regs,syn/lgn_llc.sdc,$@,lgn_regs_buffer)

synth-sta-slice: synth-buffer-slice
	$(call syn_sta,lgn_slice,$(SYN_SLICE_NETLIST),syn/lgn_slice.sdc,max,WC,slice_setup_wc,30)
	$(call syn_sta,lgn_slice,$(SYN_SLICE_NETLIST),syn/lgn_slice.sdc,min,BC,slice_hold_bc,30)
	$(call syn_sta,lgn_slice,$(SYN_SLICE_BUFFERED),syn/lgn_slice.sdc,max,WC,slice_setup_wc_buffered,30)
	$(call syn_sta,lgn_slice,$(SYN_SLICE_BUFFERED),syn/lgn_slice.sdc,min,BC,slice_hold_bc_buffered,30)

# OpenSTA keeps the last definition of a module it reads, so the buffered u_dist and u_regs
# must follow the top netlist, whose own definitions they replace.
synth-sta-top: synth-buffer-slice synth-buffer-top
	$(call syn_sta,lgn_llc,$(SYN_TOP_NETLIST) $(SYN_SLICE_NETLIST),syn/lgn_llc.sdc,max,WC,top_setup_wc,30)
	$(call syn_sta,lgn_llc,$(SYN_TOP_NETLIST) $(SYN_SLICE_NETLIST),syn/lgn_llc.sdc,min,BC,top_hold_bc,30)
	$(call syn_sta,lgn_llc,$(SYN_TOP_BUFFERED),syn/lgn_llc.sdc,max,WC,top_setup_wc_buffered,30)
	$(call syn_sta,lgn_llc,$(SYN_TOP_BUFFERED),syn/lgn_llc.sdc,min,BC,top_hold_bc_buffered,30)

synth-report:
	python3 syn/report.py $(SYN_BUILD)
