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
syn_libs = $(shell $(SYN_ORFS) LGN_PART=top print-$(1)_LIB_FILES | sed -n 's/^$(1)_LIB_FILES: //p')

# One STA run: design, netlists, SDC, delay, corner, report name, paths in full
define syn_sta
	mkdir -p $(SYN_STA)
	LGN_LIBS="$(call syn_libs,$(5))" LGN_NETLISTS="$(2)" LGN_DESIGN=$(1) LGN_SDC=$(abspath $(3)) \
	LGN_DELAY=$(4) LGN_REPORT=$(SYN_STA)/$(6).rpt LGN_PATHS=$(SYN_STA)/$(6)_paths.rpt \
	LGN_PATH_COUNT=$(7) /usr/bin/time -v $(STA) -no_init -no_splash -exit syn/sta.tcl \
	> $(SYN_STA)/$(6).log 2>&1
endef

# One buffering run of the flow's repair_design: part, netlist, design, SDC, buffered netlist
define syn_buffer
	mkdir -p $(SYN_STA)
	LGN_NETLISTS="$(2)" LGN_DESIGN=$(3) LGN_SDC=$(abspath $(4)) LGN_BUFFERED=$(5) \
	$(SYN_ORFS) LGN_PART=$(1) run RUN_SCRIPT=$(abspath syn/buffer.tcl) RUN_LOG_NAME_STEM=buffer \
	> $(SYN_STA)/$(3)_buffer.log 2>&1
endef

# The top level is synthesized with the slice as a black box and timed with the slice
# netlist linked into each of its eight instances. Setup is checked in the slow corner,
# hold in the fast one. One slice takes OpenSTA about 2.6 GB, and the top level with eight
# took 16.7 GB, so synth-sta-top needs a machine of that size with nothing else running.
# Timing before placement leaves high-fanout nets unbuffered. Each part is therefore also
# timed after the flow's buffering, and the clock target and the reset release are judged
# on that figure. The buffered top level links the buffered slice under the top level's
# own logic as synthesized, because the flow's buffering of the top level with each slice
# as an empty module drops the slices' one-bit port connections. The top level's own nets
# are then timed without their buffer trees, which leaves their long nets slower than after
# buffering.
.PHONY: synth synth-slice synth-top synth-sta synth-sta-slice synth-sta-top synth-report \
	synth-buffer-slice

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
	$(call syn_buffer,slice,$(SYN_SLICE_NETLIST),lgn_slice,syn/lgn_slice.sdc,$(SYN_SLICE_BUFFERED))

synth-sta-slice: synth-buffer-slice
	$(call syn_sta,lgn_slice,$(SYN_SLICE_NETLIST),syn/lgn_slice.sdc,max,WC,slice_setup_wc,30)
	$(call syn_sta,lgn_slice,$(SYN_SLICE_NETLIST),syn/lgn_slice.sdc,min,BC,slice_hold_bc,30)
	$(call syn_sta,lgn_slice,$(SYN_SLICE_BUFFERED),syn/lgn_slice.sdc,max,WC,slice_setup_wc_buffered,30)
	$(call syn_sta,lgn_slice,$(SYN_SLICE_BUFFERED),syn/lgn_slice.sdc,min,BC,slice_hold_bc_buffered,30)

synth-sta-top: synth-buffer-slice
	$(call syn_sta,lgn_llc,$(SYN_TOP_NETLIST) $(SYN_SLICE_NETLIST),syn/lgn_llc.sdc,max,WC,top_setup_wc,30)
	$(call syn_sta,lgn_llc,$(SYN_TOP_NETLIST) $(SYN_SLICE_NETLIST),syn/lgn_llc.sdc,min,BC,top_hold_bc,30)
	$(call syn_sta,lgn_llc,$(SYN_TOP_NETLIST) $(SYN_SLICE_BUFFERED),syn/lgn_llc.sdc,max,WC,top_setup_wc_buffered,30)
	$(call syn_sta,lgn_llc,$(SYN_TOP_NETLIST) $(SYN_SLICE_BUFFERED),syn/lgn_llc.sdc,min,BC,top_hold_bc_buffered,30)

synth-report:
	python3 syn/report.py $(SYN_BUILD)
