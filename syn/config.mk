export PLATFORM = asap7

LGN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# DESIGN
# LGN_PART picks the slice alone, or the top level with the slice as a black box
export LGN_PART ?= slice
ifeq ($(LGN_PART),slice)
export DESIGN_NAME = lgn_slice
export DESIGN_NICKNAME = lgn_slice
export SDC_FILE = $(LGN_ROOT)/syn/lgn_slice.sdc
LGN_SOURCES := $(shell grep -v '^-f' $(LGN_ROOT)/rtl/lgn_slice.f)
else
export DESIGN_NAME = lgn_llc
export DESIGN_NICKNAME = lgn_llc_top
export SDC_FILE = $(LGN_ROOT)/syn/lgn_llc.sdc
export SYNTH_BLACKBOXES = lgn_slice
export SYNTH_CANONICALIZE_TCL = $(LGN_ROOT)/syn/top_blackbox.tcl
# The slice black box has no size, so every module of the top level is kept.
export SYNTH_MINIMUM_KEEP_SIZE :=
LGN_SOURCES := $(shell grep -hv '^-f' $(LGN_ROOT)/rtl/lgn_slice.f $(LGN_ROOT)/rtl/lgn_llc.f)
endif

LGN_MACROS := fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
              fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
              fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64

export VERILOG_FILES = $(addprefix $(LGN_ROOT)/,$(LGN_SOURCES)) \
                       $(foreach macro,$(LGN_MACROS),$(LGN_ROOT)/syn/macros/$(macro).sv)
export VERILOG_TOP_PARAMS = SETS 2048

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit=65536
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# MACROS
export ADDITIONAL_LEFS = $(foreach macro,$(LGN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LGN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform adder map is left out (an empty file name disables it).
export ADDER_MAP_FILE :=
